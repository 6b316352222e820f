# =============================================================================
# formal.mk : SymbiYosys proofs
# =============================================================================
# A proof passes only when sby ends with PASS. A failed, undecided or
# crashed run, or a proof file that is missing, fails the target.
FORMAL_PROOFS := csr_seq csr_tables ddc_farrow acq_win fft_collect fft_account eq_stream loop_actuators \
                 pilot_order

.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix formal-,$(FORMAL_PROOFS))

# One proof, JOBS of them at a time
formal-%:
	@dir=$(abspath $(BUILD))/formal/$*; \
	  test -f dv/formal/$*.sby || { echo "formal: $*.sby missing"; exit 1; }; \
	  engine=$$(sed -n '/^\[engines\]/{n;p}' dv/formal/$*.sby); \
	  start=$$(date +%s); \
	  (cd dv/formal && TMPDIR=/tmp sby -f -d $$dir $*.sby) > $(BUILD)/formal/$*.log 2>&1; \
	  if [ "$$(cat $$dir/status 2>/dev/null | cut -d' ' -f1)" = PASS ]; then \
	    echo "formal: $* proved ($$engine, unbounded, $$(( $$(date +%s) - start )) s)"; \
	  else \
	    echo "formal: $* not proved, last lines of $(BUILD)/formal/$*.log:"; \
	    tail -15 $(BUILD)/formal/$*.log | sed 's/^/    /'; \
	    exit 1; \
	  fi
