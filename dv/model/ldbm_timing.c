#include <string.h>

#include "ldbm.h"

#define DISP_CONSTANT 1015068

static int log2_of(int n)
{
    int bits = 0;

    while ((1 << bits) < n)
        bits++;
    return bits;
}

void ldbm_timing_init(ldbm_timing *tm, int lanes)
{
    memset(tm, 0, sizeof(*tm));
    tm->lanes = lanes;
    ldbm_timing_load(tm, 0);
}

/* bulk dispersion plus the section sum, which saturates to 16 bits first */
int ldbm_timing_link_disp(int bulk, const int *sec_disp, const int *bypass)
{
    int64_t sum = 0;
    int s;

    for (s = 0; s < LDBM_SECTIONS; s++)
        if (!bypass[s])
            sum += sec_disp[s];
    return bulk + ldbm_sat(sum, 16);
}

void ldbm_timing_load(ldbm_timing *tm, int link_disp)
{
    int lanes = tm->lanes;
    int bits = log2_of(4 * lanes);
    int slot;

    for (slot = 0; slot < lanes / 4; slot++) {
        int64_t delta = slot - lanes / 8;
        int64_t numerator = -(int64_t)DISP_CONSTANT * link_disp * delta + ((int64_t)1 << (13 + bits));
        int index = (int)(ldbm_asr(numerator, 14 + bits) & 1023);

        ldbm_sincos(index, &tm->correction[slot]);
    }
}

/* error of one block from the forward bins in natural order */
int32_t ldbm_timing_detect(ldbm_timing *tm, const ldbm_cplx *bins_x, const ldbm_cplx *bins_y)
{
    int lanes = tm->lanes;
    int n = 4 * lanes;
    int shift = 12 - log2_of(n);
    int64_t sum = 0;
    int pol;
    int slot;

    for (pol = 0; pol < 2; pol++) {
        const ldbm_cplx *bins = pol ? bins_y : bins_x;

        for (slot = 0; slot < lanes / 4; slot++) {
            int delta = slot - lanes / 8;
            ldbm_cplx u = bins[(n - lanes + delta) % n];
            ldbm_cplx v = bins[lanes + delta];
            ldbm_cplx c = tm->correction[slot];
            int64_t tone_re = ldbm_round((int64_t)u.re * v.re + (int64_t)u.im * v.im, shift, 16);
            int64_t tone_im = ldbm_round((int64_t)u.im * v.re - (int64_t)u.re * v.im, shift, 16);

            sum += ldbm_round(tone_re * c.im + tone_im * c.re, 10, 16);
        }
    }
    tm->error = ldbm_round(sum, log2_of(lanes) - 3, 16);
    return tm->error;
}

static int64_t gain_term(int32_t error, int shift)
{
    int64_t half = shift ? (int64_t)1 << (shift - 1) : 0;

    return ldbm_asr((int64_t)error * 65536 + half, shift);
}

void ldbm_timing_update(ldbm_timing *tm, int32_t error, int kp_shift, int ki_shift)
{
    tm->integrator = ldbm_sat((int64_t)tm->integrator + gain_term(error, ki_shift), 32);
    tm->phase = (uint32_t)((int64_t)tm->phase + gain_term(error, kp_shift) + tm->integrator);
}

void ldbm_timing_write(ldbm_timing *tm, int phase)
{
    tm->phase = (uint32_t)(phase & 0xffff) << 16;
    tm->integrator = 0;
}
