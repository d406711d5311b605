#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ldbm.h"

#ifdef __cplusplus
extern "C" {
#endif

static uint32_t random_state = 12345;
static int checks;
static int failures;

static int random_range(int low, int high)
{
    random_state = random_state * 1103515245u + 12345u;
    return low + (int)((random_state >> 8) % (uint32_t)(high - low + 1));
}

static double random_gauss(double sigma)
{
    double u1 = (random_range(1, 1000000) + 0.5) / 1000001.0;
    double u2 = random_range(0, 1000000) / 1000001.0;

    return sigma * sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

static void expect(int condition, const char *what)
{
    checks++;
    if (!condition) {
        failures++;
        if (failures <= 20)
            printf("model self-test: %s\n", what);
    }
}

static void random_word(ldbm_word *word, int lanes, int limit)
{
    int lane;

    word->valid = 1;
    word->token = 0;
    for (lane = 0; lane < lanes; lane++) {
        word->x[lane].re = random_range(-limit, limit);
        word->x[lane].im = random_range(-limit, limit);
        word->y[lane].re = random_range(-limit, limit);
        word->y[lane].im = random_range(-limit, limit);
    }
}

/* rounding rule */
static void test_rounding(void)
{
    expect(ldbm_round(-3, 1, 16) == -1, "rnd(-3, 1) is -1");
    expect(ldbm_round(3, 1, 16) == 2, "rnd(3, 1) is 2");
    expect(ldbm_round(-2, 2, 16) == 0, "rnd(-2, 2) is 0");
    expect(ldbm_round(-6, 2, 16) == -1, "rnd(-6, 2) is -1");
    expect(ldbm_round(-65536, 1, 16) == -32767, "most negative code never appears");
    expect(ldbm_round(65535, 1, 16) == 32767, "positive saturation");
    expect(ldbm_round(-512, 0, 10) == -511, "ten-bit symmetric saturation");

    expect(ldbm_round_even(1, 1, 16) == 0, "re(1, 1) is 0");
    expect(ldbm_round_even(3, 1, 16) == 2, "re(3, 1) is 2");
    expect(ldbm_round_even(5, 1, 16) == 2, "re(5, 1) is 2");
    expect(ldbm_round_even(-1, 1, 16) == 0, "re(-1, 1) is 0");
    expect(ldbm_round_even(-3, 1, 16) == -2, "re(-3, 1) is -2");
    expect(ldbm_round_even(-5, 1, 16) == -2, "re(-5, 1) is -2");
    expect(ldbm_round_even(48, 5, 10) == 2, "re(48, 5) is 2");
    expect(ldbm_round_even(80, 5, 10) == 2, "re(80, 5) is 2");
    expect(ldbm_round_even(-48, 5, 10) == -2, "re(-48, 5) is -2");
    expect(ldbm_round_even(47, 5, 10) == 1, "re(47, 5) is 1");
    expect(ldbm_round_even(49, 5, 10) == 2, "re(49, 5) is 2");
    expect(ldbm_round_even(65535, 1, 16) == 32767, "re positive saturation");
    expect(ldbm_round_even(-65536, 1, 16) == -32767, "re negative saturation");
    expect(ldbm_round_even(40000, 5, 10) == 511, "re ten-bit saturation");
}

/* ties to even against the bit formula (z + 2^(k-1) - 1 + bit k of z) >> k */
static void test_round_even_formula(void)
{
    int good = 1;
    int shift;
    int64_t z;

    for (shift = 1; shift <= 5; shift += 4)
        for (z = -70000; z <= 70000; z++) {
            int64_t bit = ldbm_asr(z, shift) & 1;
            int64_t formula = ldbm_asr(z + ((int64_t)1 << (shift - 1)) - 1 + bit, shift);
            double exact = (double)z / (double)((int64_t)1 << shift);
            double nearest = floor(exact + 0.5);

            if (nearest - exact == 0.5 && fmod(nearest, 2.0) != 0)
                nearest -= 1.0;
            good &= ldbm_round_even(z, shift, 24) == (int32_t)formula;
            good &= formula == (int64_t)nearest;
        }
    expect(good, "ties-to-even rounding against its bit formula and nearest-even");
}

/* the register holds the link dispersion, so the bank turns bin k by +A*D*(k/N)^2 */
static void test_dispersion_sign(int lanes)
{
    const double turns_per_psnm = 1015068.0 / 16777216.0;
    const int values[4] = {4250, -4250, 1, -7500};
    static ldbm_cplx bank[2 * LDBM_MAX_LANES + 1];
    static ldbm_timing tm;
    int n = 4 * lanes;
    int good = 1;
    int v;
    int k;
    int slot;

    for (v = 0; v < 4; v++) {
        int disp = values[v] * lanes / 256;

        ldbm_cd_bank_values(lanes, disp, bank);
        for (k = 0; k <= 2 * lanes; k++) {
            double turns = turns_per_psnm * disp * ((double)k / n) * ((double)k / n);
            double re = 1024.0 * cos(6.283185307179586 * turns);
            double im = 1024.0 * sin(6.283185307179586 * turns);

            good &= fabs(bank[k].re - re) < 8.0 && fabs(bank[k].im - im) < 8.0;
        }

        ldbm_timing_init(&tm, lanes);
        ldbm_timing_load(&tm, disp);
        for (slot = 0; slot < lanes / 4; slot++) {
            double turns = -turns_per_psnm * disp * (slot - lanes / 8) / n;
            double re = 1024.0 * cos(6.283185307179586 * turns);
            double im = 1024.0 * sin(6.283185307179586 * turns);

            good &= fabs(tm.correction[slot].re - re) < 8.0 && fabs(tm.correction[slot].im - im) < 8.0;
        }
    }
    expect(good, "bank and timing correction follow the sign of the link dispersion");
}

/* a section whose fir keeps only a centre tap c gives rnd(c*x, 8) two words later */
static void test_fir_centre(int lanes)
{
    ldbm_dbp dbp;
    ldbm_dbp_cfg cfg;
    ldbm_word in[40];
    ldbm_word out;
    int s;
    int n;
    int lane;
    int centre = random_range(-512, 511);
    int produced = 0;
    int good = 1;

    ldbm_dbp_init(&dbp, lanes);
    ldbm_dbp_cfg_reset(&cfg);
    for (s = 0; s < LDBM_SECTIONS; s++) {
        cfg.sec[s].bypass = s != 2;
        cfg.sec[s].taps = 5;
        cfg.sec[s].coef_re[0] = s == 2 ? centre : 256;
    }
    ldbm_dbp_commit_now(&dbp, &cfg);
    for (n = 0; n < 40; n++) {
        random_word(&in[n], lanes, 511);
        if (!ldbm_dbp_step(&dbp, &cfg, &in[n], &out))
            continue;
        for (lane = 0; lane < lanes; lane++) {
            const ldbm_cplx *x = &in[produced].x[lane];
            const ldbm_cplx *y = &in[produced].y[lane];
            good &= out.x[lane].re == ldbm_round((int64_t)centre * x->re, 8, 10);
            good &= out.x[lane].im == ldbm_round((int64_t)centre * x->im, 8, 10);
            good &= out.y[lane].re == ldbm_round((int64_t)centre * y->re, 8, 10);
            good &= out.y[lane].im == ldbm_round((int64_t)centre * y->im, 8, 10);
        }
        produced++;
    }
    expect(produced == 40 - 2 * LDBM_SECTIONS, "chain delay is twelve words");
    expect(good, "centre-only FIR equals the rounded product of the input");
}

/* every section bypassed passes the input twelve words later */
static void test_bypass(int lanes)
{
    ldbm_dbp dbp;
    ldbm_dbp_cfg cfg;
    ldbm_word in[30];
    ldbm_word out;
    int n;
    int lane;
    int produced = 0;
    int good = 1;

    ldbm_dbp_init(&dbp, lanes);
    ldbm_dbp_cfg_reset(&cfg);
    for (n = 0; n < 30; n++) {
        random_word(&in[n], lanes, 511);
        in[n].token = n == 3;
        if (!ldbm_dbp_step(&dbp, &cfg, &in[n], &out))
            continue;
        for (lane = 0; lane < lanes; lane++) {
            good &= out.x[lane].re == in[produced].x[lane].re && out.x[lane].im == in[produced].x[lane].im;
            good &= out.y[lane].re == in[produced].y[lane].re && out.y[lane].im == in[produced].y[lane].im;
        }
        good &= out.token == in[produced].token;
        produced++;
    }
    expect(good, "bypassed chain is a delay of twelve words");
}

/* fft then ifft against the round-trip accuracy figures */
static void test_round_trip(int lanes, double table_snr)
{
    ldbm_cplx x[LDBM_MAX_N];
    ldbm_cplx bins[LDBM_MAX_N];
    ldbm_cplx y[2 * LDBM_MAX_LANES];
    int n = 4 * lanes;
    double signal = 0;
    double error = 0;
    int block;
    int m;
    char text[96];

    for (block = 0; block < 200; block++) {
        for (m = 0; m < n; m++) {
            x[m].re = ldbm_sat((int64_t)floor(random_gauss(64.0) + 0.5), 10);
            x[m].im = ldbm_sat((int64_t)floor(random_gauss(64.0) + 0.5), 10);
        }
        ldbm_fft_block(n, x, bins);
        ldbm_ifft_block(n, bins, y);
        for (m = 0; m < 2 * lanes; m++) {
            double dr = y[m].re - x[2 * lanes + m].re;
            double di = y[m].im - x[2 * lanes + m].im;
            signal += (double)x[2 * lanes + m].re * x[2 * lanes + m].re +
                      (double)x[2 * lanes + m].im * x[2 * lanes + m].im;
            error += dr * dr + di * di;
        }
    }
    snprintf(text, sizeof(text), "round trip SNR at LANES = %d below %.1f dB", lanes, table_snr - 0.5);
    expect(error == 0 || 10 * log10(signal / error) >= table_snr - 0.5, text);
}

/* ingress with dc, skew and iq at reset values and iq off gives four times the input */
static void test_ingress_identity(int lanes)
{
    static ldbm_ingress ing;
    static int32_t raw[12][LDBM_ADC_LANES][LDBM_MAX_LANES];
    ldbm_ing_cfg cfg;
    ldbm_ing_shadow shadow;
    ldbm_ing_status status;
    ldbm_word out;
    int n;
    int k;
    int lane;
    int produced = 0;
    int good = 1;

    ldbm_ingress_init(&ing, lanes);
    ldbm_ing_cfg_reset(&cfg);
    ldbm_ing_shadow_reset(&shadow);
    cfg.dc_en = 0;
    cfg.iq_en = 0;
    for (n = 0; n < 12; n++) {
        for (k = 0; k < LDBM_ADC_LANES; k++)
            for (lane = 0; lane < lanes; lane++)
                raw[n][k][lane] = random_range(-128, 127);
        if (!ldbm_ingress_step(&ing, &cfg, &shadow, (const int32_t(*)[LDBM_MAX_LANES])raw[n], 0, &out, &status))
            continue;
        for (lane = 0; lane < lanes; lane++) {
            good &= out.x[lane].re == ldbm_sat(4 * raw[produced][0][lane], 10);
            good &= out.x[lane].im == ldbm_sat(4 * raw[produced][1][lane], 10);
            good &= out.y[lane].re == ldbm_sat(4 * raw[produced][2][lane], 10);
            good &= out.y[lane].im == ldbm_sat(4 * raw[produced][3][lane], 10);
        }
        produced++;
    }
    expect(produced == 11 && good, "ingress at reset settings scales by four");
}

/* a commit under traffic leaves the packer once, and every boundary keeps its word delay */
static void test_chain(int lanes)
{
    static ldbm_chain chain;
    static int32_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES];
    long counts[7] = {0, 0, 0, 0, 0, 0, 0};
    int tokens = 0;
    int token_word = -1;
    int words = 400;
    int n;
    int k;
    int lane;
    int s;

    ldbm_chain_init(&chain, lanes);
    chain.direct.llr_en = 1;
    chain.direct.cpr_en = 1;
    chain.direct.foe.foe_en = 1;
    chain.direct.mimo.mode = 1;
    for (n = 0; n < words; n++) {
        if (n == 101) {
            chain.shadow.cd_disp = 300;
            for (s = 0; s < 3; s++) {
                chain.shadow.dbp.sec[s].bypass = 0;
                chain.shadow.dbp.sec[s].gamma = 900;
                chain.shadow.dbp.sec[s].coef_re[1] = 20;
            }
            chain.shadow.format = 1;
            ldbm_chain_commit(&chain);
            token_word = 102;
        }
        for (k = 0; k < LDBM_ADC_LANES; k++)
            for (lane = 0; lane < lanes; lane++)
                raw[k][lane] = random_range(-40, 40) + ((lane + n) % 4 < 2 ? 30 : -30);
        counts[6] += ldbm_chain_step(&chain, (const int32_t(*)[LDBM_MAX_LANES])raw);
        counts[0] += chain.ing_out.count;
        counts[1] += chain.cd_out.count;
        counts[2] += chain.dbp_out.count;
        counts[3] += chain.mimo_out.count;
        counts[4] += chain.foe_out.count;
        counts[5] += chain.cpr_out.count;
        tokens += chain.token_left;
    }
    expect(token_word == 102 && tokens == 1, "one token leaves the packer for one commit");
    expect(counts[0] == words - 1, "ingress delay of one word");
    expect(counts[1] == words - 2, "bulk cd leaves both words of a block after its odd word");
    expect(counts[2] == counts[1] - 12, "sections delay of twelve words");
    expect(counts[3] == counts[2] - 1 && counts[4] == counts[3], "equalizer delay of one word");
    expect(counts[5] == counts[4] - 1, "phase recovery delay of one word");
    expect(counts[6] > 0, "beats leave the packer");
}

int ldbm_selftest(void)
{
    checks = 0;
    failures = 0;
    test_rounding();
    test_round_even_formula();
    test_dispersion_sign(16);
    test_dispersion_sign(256);
    test_fir_centre(16);
    test_fir_centre(64);
    test_bypass(16);
    test_round_trip(64, 50.2);
    test_round_trip(256, 41.2);
    test_ingress_identity(16);
    test_ingress_identity(256);
    test_chain(16);
    test_chain(64);
    test_chain(256);
    printf("model self-test: %d checks, %d failures\n", checks, failures);
    return failures ? -failures : checks;
}

#ifdef __cplusplus
}
#endif
