#include <string.h>

#include "ldbm.h"

static const int grid_log2[3] = {9, 8, 7};
static const int axis_levels[3] = {1, 2, 4};

int32_t ldbm_pmon_decide(int32_t value, int format)
{
    int64_t k = ldbm_asr(value, grid_log2[format] + 1);

    if (k < -axis_levels[format])
        k = -axis_levels[format];
    if (k > axis_levels[format] - 1)
        k = axis_levels[format] - 1;
    return (int32_t)((2 * k + 1) * (1 << grid_log2[format]));
}

int ldbm_pmon_window_log2(int lanes, int log2_symbols)
{
    int least = 0;

    while ((2 << least) < lanes)
        least++;
    if (log2_symbols < least)
        return least;
    return log2_symbols > 24 ? 24 : log2_symbols;
}

uint32_t ldbm_pmon_scale(uint64_t sum, int window_log2)
{
    if (window_log2 <= 8)
        return (uint32_t)(sum << (8 - window_log2));
    return (uint32_t)(sum >> (window_log2 - 8));
}

int ldbm_pmon_snr_low(const uint32_t sig[2], const uint32_t err[2], int ratio)
{
    int pol;

    for (pol = 0; pol < 2; pol++)
        if ((uint64_t)sig[pol] * 256 < (uint64_t)err[pol] * (uint32_t)ratio)
            return 1;
    return 0;
}

void ldbm_pmon_init(ldbm_pmon *pmon, int lanes)
{
    memset(pmon, 0, sizeof(*pmon));
    pmon->lanes = lanes;
}

void ldbm_pmon_restart(ldbm_pmon *pmon)
{
    pmon->symbols = 0;
    pmon->sum_sig[0] = pmon->sum_sig[1] = 0;
    pmon->sum_err[0] = pmon->sum_err[1] = 0;
}

void ldbm_pmon_commit_now(ldbm_pmon *pmon, int format)
{
    pmon->format = format;
    ldbm_pmon_restart(pmon);
}

/* one valid CPR output word, 1 when it ends a window with the scaled sums in sig and err */
int ldbm_pmon_word(ldbm_pmon *pmon, int log2_symbols, const ldbm_cplx *x, const ldbm_cplx *y, int token,
                   int format)
{
    int syms = pmon->lanes / 2;
    int window_log2 = ldbm_pmon_window_log2(pmon->lanes, log2_symbols);
    int pol;
    int s;

    if (token) {
        pmon->format = format;
        ldbm_pmon_restart(pmon);
    }

    for (pol = 0; pol < 2; pol++) {
        const ldbm_cplx *z = pol ? y : x;

        for (s = 0; s < syms; s++) {
            int32_t a_re = ldbm_pmon_decide(z[s].re, pmon->format);
            int32_t a_im = ldbm_pmon_decide(z[s].im, pmon->format);
            int64_t d_re = (int64_t)z[s].re - a_re;
            int64_t d_im = (int64_t)z[s].im - a_im;

            pmon->sum_sig[pol] += (uint64_t)((int64_t)a_re * a_re + (int64_t)a_im * a_im);
            pmon->sum_err[pol] += (uint64_t)(d_re * d_re + d_im * d_im);
        }
    }
    pmon->symbols += syms;
    if (pmon->symbols < ((long)1 << window_log2))
        return 0;

    for (pol = 0; pol < 2; pol++) {
        pmon->sig[pol] = ldbm_pmon_scale(pmon->sum_sig[pol], window_log2);
        pmon->err[pol] = ldbm_pmon_scale(pmon->sum_err[pol], window_log2);
    }
    pmon->windows++;
    ldbm_pmon_restart(pmon);
    return 1;
}
