#include <math.h>
#include <string.h>

#include "ldbm.h"

#define COS_ENTRIES 257
#define DISP_CONSTANT 1015068

static int log2_of(int n)
{
    int bits = 0;

    while ((1 << bits) < n)
        bits++;
    return bits;
}

static int32_t cos_table(int r)
{
    static int ready;
    static int32_t table[COS_ENTRIES];

    if (!ready) {
        const double pi = 3.14159265358979323846;
        int m;

        for (m = 0; m < COS_ENTRIES; m++)
            table[m] = (int32_t)floor(1024.0 * cos(2.0 * pi * m / 1024.0) + 0.5);
        ready = 1;
    }
    return table[r];
}

void ldbm_sincos(int index, ldbm_cplx *value)
{
    int quarter = (index >> 8) & 3;
    int r = index & 255;

    switch (quarter) {
    case 0:
        value->re = cos_table(r);
        value->im = cos_table(256 - r);
        break;
    case 1:
        value->re = -cos_table(256 - r);
        value->im = cos_table(r);
        break;
    case 2:
        value->re = -cos_table(r);
        value->im = -cos_table(256 - r);
        break;
    default:
        value->re = cos_table(256 - r);
        value->im = -cos_table(r);
        break;
    }
}

/* closed form of the generator recurrence, modulo 2^FR */
void ldbm_cd_bank_values(int lanes, int disp, ldbm_cplx *bank)
{
    int fraction = 24 + 2 * log2_of(4 * lanes);
    uint64_t mask = ((uint64_t)1 << fraction) - 1;
    uint64_t a = (uint64_t)((int64_t)disp * DISP_CONSTANT) & mask;
    uint64_t offset = (uint64_t)1 << (fraction - 11);
    int k;

    for (k = 0; k <= 2 * lanes; k++) {
        uint64_t phase = (a * (uint64_t)k * (uint64_t)k + offset) & mask;
        ldbm_sincos((int)(phase >> (fraction - 10)), &bank[k]);
    }
}

void ldbm_cd_init(ldbm_cd *cd, int lanes)
{
    memset(cd, 0, sizeof(*cd));
    cd->lanes = lanes;
    ldbm_fft_init(&cd->fft_x, lanes);
    ldbm_fft_init(&cd->fft_y, lanes);
    cd->all_pass = 1;
    cd->edge = 2 * lanes;
}

void ldbm_cd_gen_start(ldbm_cd *cd)
{
    cd->written = 0;
}

void ldbm_cd_gen_done(ldbm_cd *cd, int disp)
{
    ldbm_cd_bank_values(cd->lanes, disp, cd->bank[!cd->select]);
    cd->bank_disp[!cd->select] = disp;
    cd->written = 1;
}

void ldbm_cd_commit_now(ldbm_cd *cd, const ldbm_cd_shadow *shadow)
{
    if (cd->written) {
        cd->select = !cd->select;
        cd->written = 0;
        cd->all_pass = 0;
    }
    cd->trim = shadow->trim;
    cd->edge = shadow->edge;

    /* a token waiting with an even word is dropped */
    cd->fft_x.even_token = 0;
    cd->fft_y.even_token = 0;
}

/* a bank update swaps a written bank at the next block and keeps trim and edge */
void ldbm_cd_swap(ldbm_cd *cd)
{
    cd->swap_pending = 1;
}

/* coefficient of every bin in natural order, from the active settings */
void ldbm_cd_coefficients(const ldbm_cd *cd, ldbm_cplx *coef)
{
    int n = 4 * cd->lanes;
    int k;

    for (k = 0; k < n; k++) {
        int bin = k < n / 2 ? k : k - n;
        int magnitude = bin < 0 ? -bin : bin;
        ldbm_cplx value;
        int32_t re;
        int32_t im;

        if (cd->all_pass) {
            value.re = 1024;
            value.im = 0;
        } else {
            ldbm_cplx bank = cd->bank[cd->select][magnitude];
            ldbm_cplx trim;
            int index = (int)(((int64_t)-cd->trim * bin * (1024 / n)) & 1023);

            ldbm_sincos(index, &trim);
            value = ldbm_cround((int64_t)bank.re * trim.re - (int64_t)bank.im * trim.im,
                                (int64_t)bank.re * trim.im + (int64_t)bank.im * trim.re, 10, 12);
        }

        re = value.re;
        im = value.im;
        switch (k & 3) {
        case 1:
            value.re = im;
            value.im = -re;
            break;
        case 2:
            value.re = -re;
            value.im = -im;
            break;
        case 3:
            value.re = -im;
            value.im = re;
            break;
        default:
            break;
        }
        if (!cd->all_pass && magnitude > cd->edge)
            value.re = value.im = 0;
        coef[k] = value;
    }
}

static void multiply_bins(int n, const ldbm_cplx *coef, ldbm_cplx *bins)
{
    int k;

    for (k = 0; k < n; k++) {
        ldbm_cplx x = bins[k];
        ldbm_cplx c = coef[k];
        bins[k] = ldbm_cround((int64_t)x.re * c.re - (int64_t)x.im * c.im, (int64_t)x.re * c.im + (int64_t)x.im * c.re,
                              10, 16);
    }
}

int ldbm_cd_step(ldbm_cd *cd, const ldbm_cd_shadow *shadow, const ldbm_word *in, ldbm_word out[2],
                 ldbm_cplx *bins_x, ldbm_cplx *bins_y)
{
    ldbm_cplx spectrum_x[LDBM_MAX_N];
    ldbm_cplx spectrum_y[LDBM_MAX_N];
    ldbm_cplx coef[LDBM_MAX_N];
    ldbm_cplx kept[2 * LDBM_MAX_LANES];
    int lanes = cd->lanes;
    int n = 4 * lanes;
    int token_x;
    int token_y;

    ldbm_fft_step(&cd->fft_y, in->y, in->token, spectrum_y, &token_y);
    if (!ldbm_fft_step(&cd->fft_x, in->x, in->token, spectrum_x, &token_x))
        return 0;

    if (bins_x)
        memcpy(bins_x, spectrum_x, sizeof(ldbm_cplx) * n);
    if (bins_y)
        memcpy(bins_y, spectrum_y, sizeof(ldbm_cplx) * n);

    if (cd->swap_pending && cd->written) {
        cd->select = !cd->select;
        cd->written = 0;
        cd->all_pass = 0;
    }
    cd->swap_pending = 0;
    if (token_x)
        ldbm_cd_commit_now(cd, shadow);
    ldbm_cd_coefficients(cd, coef);
    multiply_bins(n, coef, spectrum_x);
    multiply_bins(n, coef, spectrum_y);

    ldbm_ifft_block(n, spectrum_x, kept);
    memcpy(out[0].x, kept, sizeof(ldbm_cplx) * lanes);
    memcpy(out[1].x, kept + lanes, sizeof(ldbm_cplx) * lanes);
    ldbm_ifft_block(n, spectrum_y, kept);
    memcpy(out[0].y, kept, sizeof(ldbm_cplx) * lanes);
    memcpy(out[1].y, kept + lanes, sizeof(ldbm_cplx) * lanes);

    out[0].valid = out[1].valid = 1;
    out[0].token = token_x;
    out[1].token = 0;
    return 2;
}
