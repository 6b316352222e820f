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
	@for p in $(FORMAL_PROOFS); do \
	  dir=$(abspath $(BUILD))/formal/$$p; \
	  test -f dv/formal/$$p.sby || { echo "formal: $$p.sby missing"; exit 1; }; \
	  engine=$$(sed -n '/^\[engines\]/{n;p}' dv/formal/$$p.sby); \
	  start=$$(date +%s); \
	  (cd dv/formal && TMPDIR=/tmp sby -f -d $$dir $$p.sby) > $(BUILD)/formal/$$p.log 2>&1; \
	  if [ "$$(cat $$dir/status 2>/dev/null | cut -d' ' -f1)" = PASS ]; then \
	    echo "formal: $$p proved ($$engine, unbounded, $$(( $$(date +%s) - start )) s)"; \
	  else \
	    echo "formal: $$p not proved, last lines of $(BUILD)/formal/$$p.log:"; \
	    tail -15 $(BUILD)/formal/$$p.log | sed 's/^/    /'; \
	    exit 1; \
	  fi; \
	done
