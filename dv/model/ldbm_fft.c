#include <math.h>
#include <string.h>

#include "ldbm.h"

#define TWIDDLE_SIZE 1024

static const int exponent_of_quarter[4] = {0, 2, 1, 3};

void ldbm_twiddle(int entry, ldbm_cplx *w)
{
    static int ready;
    static ldbm_cplx table[TWIDDLE_SIZE];

    if (!ready) {
        const double pi = 3.14159265358979323846;
        int m;

        for (m = 0; m < TWIDDLE_SIZE; m++) {
            table[m].re = (int32_t)floor(16384.0 * cos(2.0 * pi * m / TWIDDLE_SIZE) + 0.5);
            table[m].im = (int32_t)floor(-16384.0 * sin(2.0 * pi * m / TWIDDLE_SIZE) + 0.5);
        }
        ready = 1;
    }
    *w = table[entry & (TWIDDLE_SIZE - 1)];
}

static int log2_of(int n)
{
    int bits = 0;

    while ((1 << bits) < n)
        bits++;
    return bits;
}

static int reverse_bits(int k, int bits)
{
    int out = 0;
    int b;

    for (b = 0; b < bits; b++)
        out |= ((k >> b) & 1) << (bits - 1 - b);
    return out;
}

static ldbm_cplx twiddle_multiply(ldbm_cplx v, ldbm_cplx w, int conjugate)
{
    int64_t wi = conjugate ? -(int64_t)w.im : w.im;
    int64_t re = (int64_t)v.re * w.re - (int64_t)v.im * wi;
    int64_t im = (int64_t)v.re * wi + (int64_t)v.im * w.re;

    return ldbm_cround(re, im, 14, 16);
}

static ldbm_cplx stage_twiddle(int span, int m)
{
    int group = 4 * span;
    int r = m % group;
    int quarter = r / span;
    int i = r % span;
    ldbm_cplx w;

    ldbm_twiddle(i * exponent_of_quarter[quarter] * (TWIDDLE_SIZE / group), &w);
    return w;
}

static ldbm_cplx times_minus_j(ldbm_cplx v)
{
    ldbm_cplx out;

    out.re = v.im;
    out.im = -v.re;
    return out;
}

static ldbm_cplx times_plus_j(ldbm_cplx v)
{
    ldbm_cplx out;

    out.re = -v.im;
    out.im = v.re;
    return out;
}

void ldbm_fft_block(int n, const ldbm_cplx *x, ldbm_cplx *bins)
{
    ldbm_cplx v[LDBM_MAX_N];
    int stages = log2_of(n);
    int stage;
    int m;
    int k;

    for (m = 0; m < n; m++) {
        v[m].re = 32 * x[m].re;
        v[m].im = 32 * x[m].im;
    }

    for (stage = 0; stage < stages; stage++) {
        int span = n >> (stage + 1);

        for (m = 0; m < n; m++) {
            if (m % (2 * span) < span) {
                ldbm_cplx a = v[m];
                ldbm_cplx b = v[m + span];
                v[m] = ldbm_cround_even((int64_t)a.re + b.re, (int64_t)a.im + b.im, 1, 16);
                v[m + span] = ldbm_cround_even((int64_t)a.re - b.re, (int64_t)a.im - b.im, 1, 16);
            }
        }

        if (stage % 2 == 0 && stage < stages - 1) {
            for (m = 0; m < n; m++)
                if (2 * (m % (2 * span)) >= 3 * span)
                    v[m] = times_minus_j(v[m]);
        } else if (stage % 2 == 1) {
            for (m = 0; m < n; m++)
                v[m] = twiddle_multiply(v[m], stage_twiddle(span, m), 0);
        }
    }

    for (k = 0; k < n; k++)
        bins[k] = v[reverse_bits(k, stages)];
}

void ldbm_ifft_block(int n, const ldbm_cplx *bins, ldbm_cplx *y)
{
    ldbm_cplx v[LDBM_MAX_N];
    int stages = log2_of(n);
    int half = n / 2;
    int stage;
    int m;
    int k;

    for (k = 0; k < n; k++)
        v[reverse_bits(k, stages)] = bins[k];

    for (stage = stages - 1; stage >= 1; stage--) {
        int span = n >> (stage + 1);

        if (stage % 2 == 0 && stage < stages - 1) {
            for (m = 0; m < n; m++)
                if (2 * (m % (2 * span)) >= 3 * span)
                    v[m] = times_plus_j(v[m]);
        } else if (stage % 2 == 1) {
            for (m = 0; m < n; m++)
                v[m] = twiddle_multiply(v[m], stage_twiddle(span, m), 1);
        }

        for (m = 0; m < n; m++) {
            if (m % (2 * span) < span) {
                ldbm_cplx a = v[m];
                ldbm_cplx b = v[m + span];
                v[m].re = ldbm_sat((int64_t)a.re + b.re, 16);
                v[m].im = ldbm_sat((int64_t)a.im + b.im, 16);
                v[m + span].re = ldbm_sat((int64_t)a.re - b.re, 16);
                v[m + span].im = ldbm_sat((int64_t)a.im - b.im, 16);
            }
        }
    }

    /* stage 0 keeps only the differences */
    for (m = 3 * n / 4; m < n; m++)
        v[m] = times_plus_j(v[m]);
    for (m = 0; m < half; m++)
        y[m] = ldbm_cround_even((int64_t)v[m].re - v[m + half].re, (int64_t)v[m].im - v[m + half].im, 5, 10);
}

void ldbm_fft_init(ldbm_fft *fft, int lanes)
{
    memset(fft, 0, sizeof(*fft));
    fft->lanes = lanes;
}

int ldbm_fft_step(ldbm_fft *fft, const ldbm_cplx *word, int token, ldbm_cplx *bins, int *token_out)
{
    ldbm_cplx *block = fft->block;
    int lanes = fft->lanes;

    if (!fft->odd) {
        memcpy(fft->even, word, sizeof(ldbm_cplx) * lanes);
        fft->even_token = token;
        fft->odd = 1;
        return 0;
    }

    memcpy(block, fft->overlap, sizeof(ldbm_cplx) * 2 * lanes);
    memcpy(block + 2 * lanes, fft->even, sizeof(ldbm_cplx) * lanes);
    memcpy(block + 3 * lanes, word, sizeof(ldbm_cplx) * lanes);
    ldbm_fft_block(4 * lanes, block, bins);

    *token_out = fft->even_token | token;
    memcpy(fft->overlap, block + 2 * lanes, sizeof(ldbm_cplx) * 2 * lanes);
    fft->odd = 0;
    return 1;
}

void ldbm_fft_bin_word(const ldbm_cplx *bins, int lanes, int half, int word, ldbm_cplx *out)
{
    int lane;

    for (lane = 0; lane < lanes; lane++)
        out[lane] = bins[4 * lane + 2 * word + half];
}

void ldbm_fft_bin_unword(const ldbm_cplx *in, int lanes, int half, int word, ldbm_cplx *bins)
{
    int lane;

    for (lane = 0; lane < lanes; lane++)
        bins[4 * lane + 2 * word + half] = in[lane];
}
