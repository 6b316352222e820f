#!/usr/bin/env python3
# =============================================================================
# fft_model.py : block floating point FFT model of jcs_fft
# =============================================================================
"""Radix-2 decimation-in-frequency FFT with the scaling rules of jcs_fft.

Each stage scales by 0, 1 or 2 bits, chosen from the peak of its input, and
rounds to the nearest with ties to even. Twiddles are cos and sin of
2*pi*i/8192 rounded on a scale of 65536. The result is in natural order.
"""
import numpy as np

_ANGLE = np.arange(2048) * 2.0 * np.pi / 8192.0
COS = np.round(65536.0 * np.cos(_ANGLE)).astype(np.int64)
SIN = np.round(65536.0 * np.sin(_ANGLE)).astype(np.int64)


def round_even(value, bits):
    if bits == 0:
        return value
    quotient = value >> bits
    rest = value & ((1 << bits) - 1)
    half = 1 << (bits - 1)
    up = (rest > half) | ((rest == half) & ((quotient & 1) == 1))
    return quotient + up.astype(np.int64)


def stage_shift(re, im):
    ones = np.bitwise_or.reduce(np.concatenate([re ^ (re >> 63), im ^ (im >> 63)]))
    if ones & (1 << 16):
        return 2
    if ones & (1 << 15):
        return 1
    return 0


def transform(re, im, stages, inverse=False):
    """Return (mantissas in natural bin order, exponent)."""
    size = 1 << stages
    re = np.asarray(re, dtype=np.int64).copy()
    im = np.asarray(im, dtype=np.int64).copy()
    exponent = 0
    count = np.arange(size // 2)
    for stage in range(stages):
        shift = stage_shift(re, im)
        exponent += shift
        span = stages - 1 - stage
        low = count & ((1 << span) - 1)
        top = ((count >> span) << (span + 1)) | low
        bottom = top + (1 << span)
        angle = low << (12 - span)
        quarter = angle >> 11
        entry = angle & 2047
        w_re = np.where(quarter == 0, COS[entry], -SIN[entry])
        w_im = np.where(quarter == 0, -SIN[entry], -COS[entry])
        if inverse:
            w_im = -w_im
        d_re = re[top] - re[bottom]
        d_im = im[top] - im[bottom]
        new_re = np.empty_like(re)
        new_im = np.empty_like(im)
        new_re[top] = round_even(re[top] + re[bottom], shift)
        new_im[top] = round_even(im[top] + im[bottom], shift)
        new_re[bottom] = round_even(d_re * w_re - d_im * w_im, 16 + shift)
        new_im[bottom] = round_even(d_re * w_im + d_im * w_re, 16 + shift)
        re, im = new_re, new_im
    order = np.zeros(size, dtype=np.int64)
    for bit in range(stages):
        order |= ((np.arange(size) >> bit) & 1) << (stages - 1 - bit)
    return re[order] + 1j * im[order], exponent
