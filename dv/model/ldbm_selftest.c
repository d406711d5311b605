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

/* active trim and edge of the bulk cd from reset, kept by a sequencer bank update */
static void test_cd_reset(int lanes)
{
    static ldbm_chain chain;
    static ldbm_cplx coef[LDBM_MAX_N];
    static ldbm_cplx bank[LDBM_BANK_MAX];
    static ldbm_word in;
    static ldbm_word out[2];
    int n = 4 * lanes;
    int disp;
    int produced = 0;
    int equal = 1;
    int word;
    int k;
    char text[96];

    ldbm_chain_init(&chain, lanes);
    disp = ldbm_chain_bulk_max(&chain) / 2;
    snprintf(text, sizeof(text), "shadow CD_TRIM 0 and CD_EDGE %d at reset, LANES = %d", 2 * lanes, lanes);
    expect(chain.shadow.cd.trim == 0 && chain.shadow.cd.edge == 2 * lanes, text);
    snprintf(text, sizeof(text), "active trim and edge hold the shadow reset values, LANES = %d", lanes);
    expect(chain.cd.trim == 0 && chain.cd.edge == 2 * lanes && chain.cd.all_pass, text);

    /* an uncommitted shadow edit must not reach the active copy at the swap */
    chain.shadow.cd.trim = 5;
    chain.shadow.cd.edge = 3;
    chain.scan_est = disp;
    expect(ldbm_chain_bank_update(&chain) == 1, "bank update from reset writes a bank");
    memset(&in, 0, sizeof(in));
    in.valid = 1;
    for (word = 0; word < 4 && !produced; word++)
        produced = ldbm_cd_step(&chain.cd, &chain.shadow.cd, &in, out, NULL, NULL);
    snprintf(text, sizeof(text), "bank update ends the all-pass mode and keeps trim 0 and edge %d, LANES = %d",
             2 * lanes, lanes);
    expect(produced == 2 && !chain.cd.all_pass && chain.cd.select == 1 && chain.cd.trim == 0 &&
               chain.cd.edge == 2 * lanes, text);

    /* every bin carries its bank value times (-j)^k, none is zeroed by the edge */
    ldbm_cd_bank_values(lanes, disp, bank);
    ldbm_cd_coefficients(&chain.cd, coef);
    for (k = 0; k < n; k++) {
        int bin = k < n / 2 ? k : k - n;
        ldbm_cplx value = bank[bin < 0 ? -bin : bin];
        ldbm_cplx turned = value;

        if ((k & 3) == 1) {
            turned.re = value.im;
            turned.im = -value.re;
        } else if ((k & 3) == 2) {
            turned.re = -value.re;
            turned.im = -value.im;
        } else if ((k & 3) == 3) {
            turned.re = -value.im;
            turned.im = value.re;
        }
        equal &= coef[k].re == turned.re && coef[k].im == turned.im && (value.re || value.im);
    }
    snprintf(text, sizeof(text), "coefficients after the bank update are the bank of %d ps/nm, LANES = %d", disp,
             lanes);
    expect(equal, text);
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

/* IQ_ADAPT set after some words: the steps formed while it was clear are applied D_IQ - 1 words
   late, and clearing it reloads the host values at the next word */
static void test_ingress_iq_switch(void)
{
    enum { LANES = 16, SET_AT = 40, CLEAR_AT = 70, WORDS = 90 };
    static ldbm_ingress ing;
    static int64_t step[WORDS];
    int32_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES];
    ldbm_ing_cfg cfg;
    ldbm_ing_shadow shadow;
    ldbm_ing_status status;
    ldbm_word out;
    int64_t expected = (int64_t)2048 << 16;
    int produced = 0;
    int held = 1;
    int applied = 1;
    int reloaded = 1;
    int moved = 0;
    int lane;
    int n;

    ldbm_ingress_init(&ing, LANES);
    ldbm_ing_cfg_reset(&cfg);
    ldbm_ing_shadow_reset(&shadow);
    cfg.dc_en = 0;
    cfg.iq_shift = 6;
    for (n = 0; n < WORDS + 1; n++) {
        for (lane = 0; lane < LANES; lane++) {
            raw[0][lane] = random_range(-100, 100);
            raw[1][lane] = random_range(-60, 60);
            raw[2][lane] = random_range(-100, 100);
            raw[3][lane] = random_range(-100, 100);
        }
        cfg.iq_adapt = produced >= SET_AT && produced < CLEAR_AT;
        if (!ldbm_ingress_step(&ing, &cfg, &shadow, (const int32_t(*)[LDBM_MAX_LANES])raw, 0, &out, &status))
            continue;

        /* the gain step of this word by the page formula, from its X outputs */
        {
            int64_t sum = 0;
            for (lane = 0; lane < LANES; lane++)
                sum += (int64_t)out.x[lane].re * out.x[lane].re - (int64_t)out.x[lane].im * out.x[lane].im;
            step[produced] = ldbm_round(sum * 8192, 4 + cfg.iq_shift, 28);
        }
        if (produced < SET_AT) {
            held &= ing.gain_acc[0] == (int64_t)2048 << 16;
        } else if (produced < CLEAR_AT) {
            expected += step[produced - (LDBM_IQ_DELAY - 1)];
            applied &= ing.gain_acc[0] == expected;
            moved |= step[produced - (LDBM_IQ_DELAY - 1)] != 0;
        } else {
            reloaded &= ing.gain_acc[0] == (int64_t)2048 << 16;
        }
        produced++;
    }
    expect(held, "IQ gain state holds the host value while IQ_ADAPT is clear");
    expect(applied && moved, "steps formed before IQ_ADAPT was set are applied D_IQ - 1 words later");
    expect(reloaded, "clearing IQ_ADAPT reloads the host value at the next word");
}

/* a commit under traffic leaves the packer once, and every boundary keeps its word delay */
static void test_chain(int lanes)
{
    static ldbm_chain chain;
    static int32_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES];
    long counts[7] = {0, 0, 0, 0, 0, 0, 0};
    long section_words[LDBM_SECTIONS] = {0, 0, 0, 0, 0, 0};
    static ldbm_demap demap;
    ldbm_demap_cfg demap_cfg = {0, 256};
    int last_equal = 1;
    int llr_equal = 1;
    int tokens = 0;
    int token_word = -1;
    int words = 400;
    int n;
    int k;
    int lane;
    int s;

    ldbm_chain_init(&chain, lanes);
    ldbm_demap_init(&demap, lanes);
    ldbm_demap_commit_now(&demap, &demap_cfg);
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
        for (s = 0; s < LDBM_SECTIONS; s++)
            section_words[s] += chain.sec_out[s].count;
        for (k = 0; k < chain.dbp_out.count; k++)
            last_equal &= chain.sec_out[LDBM_SECTIONS - 1].count == chain.dbp_out.count &&
                          !memcmp(&chain.sec_out[LDBM_SECTIONS - 1].word[k], &chain.dbp_out.word[k], sizeof(ldbm_word));
        for (k = 0; k < chain.cpr_out.count; k++) {
            int8_t llr[LDBM_MAX_LLRS];
            int format;

            ldbm_demap_step(&demap, &demap_cfg, chain.cpr_out.word[k].x, chain.cpr_out.word[k].y,
                            chain.cpr_out.word[k].token, llr, &format);
            llr_equal &= format == chain.llr_format[k] && !memcmp(llr, chain.llr_word[k], sizeof(llr));
        }
        demap_cfg.format = chain.shadow.format;
        demap_cfg.scale = chain.shadow.llr_scale;
    }
    for (s = 0; s < LDBM_SECTIONS; s++)
        expect(section_words[s] == counts[1] - 2 * (s + 1), "each section delays by two words");
    expect(last_equal, "the last section word is the chain output");
    expect(llr_equal, "kept LLRs equal a second demapper on the CPR words");
    expect(token_word == 102 && tokens == 1, "one token leaves the packer for one commit");
    expect(counts[0] == words - 1, "ingress delay of one word");
    expect(counts[1] == words - 2, "bulk cd leaves both words of a block after its odd word");
    expect(counts[2] == counts[1] - 12, "sections delay of twelve words");
    expect(counts[3] == counts[2] - 1 && counts[4] == counts[3], "equalizer delay of one word");
    expect(counts[5] == counts[4] - 2, "phase recovery delay of two words");
    expect(counts[6] > 0, "beats leave the packer");
}

/* rings and thresholds from the grid of each format */
static void test_mimo_rings(void)
{
    static const int grid[3] = {512, 256, 128};
    static const int levels[3] = {1, 2, 4};
    int format;

    for (format = 0; format < 3; format++) {
        double radius[16];
        int rings = 0;
        int a;
        int b;
        int t;

        for (a = 1; a < 2 * levels[format]; a += 2)
            for (b = a; b < 2 * levels[format]; b += 2) {
                double power = (double)grid[format] * grid[format] * (a * a + b * b);
                int known = 0;

                for (t = 0; t < rings; t++)
                    known |= radius[t] == power;
                if (!known)
                    radius[rings++] = power;
            }
        for (a = 0; a < rings; a++)
            for (b = a + 1; b < rings; b++)
                if (radius[b] < radius[a]) {
                    double swap = radius[a];

                    radius[a] = radius[b];
                    radius[b] = swap;
                }
        for (t = 0; t < rings; t++) {
            uint32_t ring = (uint32_t)radius[t];
            uint32_t threshold;

            expect(ldbm_mimo_ring(ring, format) == ring, "a point on a ring takes that ring");
            if (t + 1 == rings)
                continue;
            threshold = (uint32_t)ceil(pow((sqrt(radius[t]) + sqrt(radius[t + 1])) / 2.0, 2.0));
            expect(ldbm_mimo_ring(threshold, format) == (uint32_t)radius[t + 1], "a threshold takes the outer ring");
            expect(ldbm_mimo_ring(threshold - 1, format) == ring, "below a threshold takes the inner ring");
        }
        expect(ldbm_mimo_ring(0, format) == (uint32_t)radius[0], "zero power takes the inner ring");
        expect(ldbm_mimo_ring(4000000, format) == (uint32_t)radius[rings - 1], "a large power takes the outer ring");

        /* 64QAM targets a fifth of the way from the ring to R64 = 58 g², 16QAM targets three quarters of the
           way to R16 = E|a|^4 / E|a|^2 = 13.2 g² */
        for (t = 0; t < rings; t++) {
            uint32_t ring = (uint32_t)radius[t];
            uint32_t r16 = (uint32_t)floor(13.2 * 256 * 256 + 0.5);
            uint32_t target = format == 2   ? (uint32_t)((4 * (uint64_t)ring + 58 * 128 * 128 + 2) / 5)
                              : format == 1 ? (uint32_t)(((uint64_t)ring + 3 * (uint64_t)r16 + 2) / 4)
                                            : ring;

            expect(ldbm_mimo_target(ring, format) == target, "the target of a ring");
        }
    }
    expect(LDBM_MIMO_CUT64 == 106 * 128 * 128, "the 64QAM cut is 106 g²");
    expect(LDBM_MIMO_CUT16 == 43 * 256 * 256 / 2, "the 16QAM cut is 21.5 g²");
    expect(LDBM_MIMO_PULL16 == -(256 * 256 >> 8), "the 16QAM pull is the error of one g² above the target");
}

static void snapshot_spike(ldbm_mimo_snapshot *snap, int filter, int tap, int value)
{
    snap->re[filter][tap] = value;
}

static void test_mimo_checks(void)
{
    ldbm_mimo_snapshot snap;
    int64_t s_re[4];
    int64_t s_im[4];
    int tap;

    memset(&snap, 0, sizeof(snap));
    snap.sing_thresh = 4096;
    snap.centre_thresh = 16;
    expect(!ldbm_mimo_singular(&snap), "zero taps are not singular");
    expect(ldbm_mimo_off_centre(&snap) == 0, "zero taps are centred");

    snapshot_spike(&snap, 0, 7, 8192);
    snapshot_spike(&snap, 3, 7, 8192);
    expect(!ldbm_mimo_singular(&snap), "the centre spike is not singular");
    expect(ldbm_mimo_off_centre(&snap) == 0, "the centre spike is centred");

    memset(&snap, 0, sizeof(snap));
    snap.sing_thresh = 4096;
    snapshot_spike(&snap, 0, 7, 8192);
    snapshot_spike(&snap, 2, 6, 8192);
    expect(ldbm_mimo_singular(&snap), "both outputs on x are singular");
    snap.sing_thresh = 0;
    expect(!ldbm_mimo_singular(&snap), "THRESH 0 turns the check off");

    /* both outputs on x with y one symbol late are singular in every bin */
    memset(&snap, 0, sizeof(snap));
    snap.sing_thresh = 4096;
    snapshot_spike(&snap, 0, 7, 8192);
    snapshot_spike(&snap, 2, 9, 8192);
    expect(ldbm_mimo_singular(&snap), "both outputs on x a symbol apart are singular");

    /* rows equal at bins + and - but not at DC: taps 5 and 9 of yy cancel at a quarter of the symbol rate */
    memset(&snap, 0, sizeof(snap));
    snap.sing_thresh = 4096;
    snapshot_spike(&snap, 0, 7, 8192);
    snapshot_spike(&snap, 2, 7, 8192);
    snapshot_spike(&snap, 3, 5, 4096);
    snapshot_spike(&snap, 3, 9, 4096);
    ldbm_mimo_bin(&snap, 0, s_re, s_im);
    expect(s_re[0] == 8192 && s_re[2] == 8192 && s_re[3] == 8192 && s_im[3] == 0, "bin 0 holds the tap sums");
    ldbm_mimo_bin(&snap, 1, s_re, s_im);
    expect(s_re[0] == 8192 && s_re[2] == 8192 && s_re[3] == 0 && s_im[3] == 0, "bin + cancels taps 5 and 9");
    ldbm_mimo_bin(&snap, -1, s_re, s_im);
    expect(s_re[3] == 0 && s_im[3] == 0, "bin - cancels taps 5 and 9");
    expect(ldbm_mimo_singular(&snap), "rows proportional at bins + and - are singular");

    /* tap 6 lies at +45 degrees in bin + and -45 degrees in bin -, through the sqrt(2) weights */
    memset(&snap, 0, sizeof(snap));
    snap.re[1][6] = 8000;
    ldbm_mimo_bin(&snap, 1, s_re, s_im);
    expect(s_re[1] == 5656 && s_im[1] == 5656, "bin + of tap 6");
    ldbm_mimo_bin(&snap, -1, s_re, s_im);
    expect(s_re[1] == 5656 && s_im[1] == -5657, "bin - of tap 6");

    /* an off-diagonal pair is a polarization swap, not a singularity */
    memset(&snap, 0, sizeof(snap));
    snap.sing_thresh = 65535;
    snapshot_spike(&snap, 1, 7, 5000);
    snapshot_spike(&snap, 2, 7, -5000);
    expect(!ldbm_mimo_singular(&snap), "a swap is not singular");

    for (tap = 0; tap < LDBM_MIMO_TAPS; tap++) {
        int offset = tap - LDBM_MIMO_CENTRE;

        memset(&snap, 0, sizeof(snap));
        snap.centre_thresh = 16;
        snapshot_spike(&snap, 0, tap, 6000);
        snapshot_spike(&snap, 3, tap, -6000);
        expect(ldbm_mimo_off_centre(&snap) == (offset > 2 ? 1 : offset < -2 ? -1 : 0),
               "centering at a threshold of one symbol");
        snap.centre_thresh = 8;
        expect(ldbm_mimo_off_centre(&snap) == (offset > 1 ? 1 : offset < -1 ? -1 : 0),
               "centering at a threshold of one tap");
    }
}

/* |det|² / (p_x·p_y) of one bin in double precision. The responses are exact but for the floor of
   O·23170 / 2^15, which the page takes as the response. */
static double singular_ratio(const ldbm_mimo_snapshot *snap, int sign)
{
    double re[4];
    double im[4];
    double det_re;
    double det_im;
    double p_x;
    double p_y;
    int filter;
    int j;

    for (filter = 0; filter < 4; filter++) {
        double e_re = 0;
        double e_im = 0;
        double o_re = 0;
        double o_im = 0;

        for (j = 0; j < LDBM_MIMO_TAPS; j++) {
            double angle = -sign * 3.14159265358979323846 * (j - LDBM_MIMO_CENTRE) / 4.0;
            double gain = (sign != 0 && j % 2 == 0) ? sqrt(2.0) : 1.0;
            double w_re = floor(gain * cos(angle) + 0.5);
            double w_im = floor(gain * sin(angle) + 0.5);
            double part_re = snap->re[filter][j] * w_re - snap->im[filter][j] * w_im;
            double part_im = snap->re[filter][j] * w_im + snap->im[filter][j] * w_re;

            if (sign != 0 && j % 2 == 0) {
                o_re += part_re;
                o_im += part_im;
            } else {
                e_re += part_re;
                e_im += part_im;
            }
        }
        re[filter] = e_re + floor(o_re * 23170.0 / 32768.0);
        im[filter] = e_im + floor(o_im * 23170.0 / 32768.0);
    }
    det_re = re[0] * re[3] - im[0] * im[3] - (re[1] * re[2] - im[1] * im[2]);
    det_im = re[0] * im[3] + im[0] * re[3] - (re[1] * im[2] + im[1] * re[2]);
    p_x = re[0] * re[0] + im[0] * im[0] + re[1] * re[1] + im[1] * im[1];
    p_y = re[2] * re[2] + im[2] * im[2] + re[3] * re[3] + im[3] * im[3];
    return (det_re * det_re + det_im * det_im) / (p_x * p_y);
}

/* the test over the whole tap range: every bin decides as |det|² < (THRESH/2^16)·p_x·p_y wherever the exact
   ratio lies outside a factor of two of the threshold, from taps of a few LSB up to full-scale tap sums */
static void test_mimo_sing_range(void)
{
    ldbm_mimo_snapshot snap;
    int decided[2] = {0, 0};
    int wrong = 0;
    int trial;

    /* rows a factor of ten apart with tap sums of 180,000 and more, which a 16-bit response would saturate */
    memset(&snap, 0, sizeof(snap));
    snap.sing_thresh = snap.bin_thresh = 4096;
    for (trial = 3; trial <= 11; trial++) {
        snap.re[0][trial] = 20000;
        snap.re[1][trial] = 4000;
        snap.re[2][trial] = 2000;
        snap.re[3][trial] = 400;
    }
    expect(ldbm_mimo_singular(&snap), "proportional rows at large tap sums are singular");
    for (trial = 3; trial <= 11; trial++)
        snap.re[3][trial] = -400;
    expect(!ldbm_mimo_singular(&snap), "independent rows at large tap sums are not singular");

    /* full-scale taps everywhere in two equal rows */
    memset(&snap, 0, sizeof(snap));
    snap.sing_thresh = snap.bin_thresh = 1;
    for (trial = 0; trial < LDBM_MIMO_TAPS; trial++) {
        snap.re[0][trial] = snap.re[2][trial] = 32767;
        snap.im[1][trial] = snap.im[3][trial] = -32768;
    }
    expect(ldbm_mimo_singular(&snap), "equal rows at full scale are singular at THRESH 1");

    /* taps of one and two LSB */
    memset(&snap, 0, sizeof(snap));
    snap.sing_thresh = snap.bin_thresh = 4096;
    snap.re[0][7] = 2;
    snap.re[2][7] = 2;
    expect(ldbm_mimo_singular(&snap), "both outputs on x through taps of two LSB are singular");
    memset(&snap, 0, sizeof(snap));
    snap.sing_thresh = snap.bin_thresh = 65535;
    snap.re[0][7] = 1;
    snap.re[3][7] = 1;
    expect(!ldbm_mimo_singular(&snap), "an identity of one LSB is not singular");

    for (trial = 0; trial < 3000; trial++) {
        int scale = random_range(0, 14);
        int amplitude = 1 << scale;
        double mix = pow(2.0, random_range(-12, 0));
        int filter;
        int sign;
        int j;

        memset(&snap, 0, sizeof(snap));
        snap.sing_thresh = snap.bin_thresh = random_range(1, 65535);
        for (j = 0; j < LDBM_MIMO_TAPS; j++) {
            double c = random_gauss(1.0);

            for (filter = 0; filter < 2; filter++) {
                snap.re[filter][j] = (int32_t)floor(amplitude * random_gauss(0.5) + 0.5);
                snap.im[filter][j] = (int32_t)floor(amplitude * random_gauss(0.5) + 0.5);
            }
            /* y row near c times the x row, off by an independent part of relative size mix */
            for (filter = 2; filter < 4; filter++) {
                double re = c * snap.re[filter - 2][j] + mix * amplitude * random_gauss(0.5);
                double im = c * snap.im[filter - 2][j] + mix * amplitude * random_gauss(0.5);

                snap.re[filter][j] = (int32_t)floor(re + 0.5);
                snap.im[filter][j] = (int32_t)floor(im + 0.5);
            }
            for (filter = 0; filter < 4; filter++) {
                snap.re[filter][j] = snap.re[filter][j] > 32767 ? 32767 : snap.re[filter][j] < -32768 ? -32768 : snap.re[filter][j];
                snap.im[filter][j] = snap.im[filter][j] > 32767 ? 32767 : snap.im[filter][j] < -32768 ? -32768 : snap.im[filter][j];
            }
        }
        for (sign = -1; sign <= 1; sign++) {
            double ratio = singular_ratio(&snap, sign);
            double limit = snap.sing_thresh / 65536.0;

            if (ratio != ratio || (ratio > 0.5 * limit && ratio < 2.0 * limit))
                continue;
            decided[ratio < limit]++;
            if (ldbm_mimo_singular_bin(&snap, sign, snap.sing_thresh) != (ratio < limit))
                wrong++;
        }
    }
    expect(wrong == 0, "every clear case over the tap range decides as the exact ratio");
    expect(decided[0] > 1000 && decided[1] > 1000, "clear cases on both sides of the threshold");
}

static void mimo_settings(ldbm_mimo_cfg *cfg, int mode)
{
    memset(cfg, 0, sizeof(*cfg));
    cfg->taps = 15;
    cfg->mode = mode;
    cfg->mu_shift = 9;
    cfg->cma_r2 = 524288;
    cfg->sing_thresh = 4096;
    cfg->centre_thresh = 16;
    cfg->centre_en = 1;
}

static void zero_word(ldbm_word *word)
{
    memset(word, 0, sizeof(*word));
    word->valid = 1;
}

/* with a zero input the errors vanish, so only the checks change the taps */
static void test_mimo_actions(void)
{
    static ldbm_mimo mimo;
    static ldbm_word word;
    ldbm_cplx x[LDBM_MAX_SYMS];
    ldbm_cplx y[LDBM_MAX_SYMS];
    ldbm_mimo_cfg cfg;
    int token;
    int restart_word = -1;
    int drop_word = -1;
    int n;

    mimo_settings(&cfg, 1);
    cfg.init_spike = 0;
    ldbm_mimo_init(&mimo, 16);
    ldbm_mimo_host_write(&mimo, 0, 7, 8192);
    ldbm_mimo_host_write(&mimo, 2, 6, 8192);
    ldbm_mimo_host_write(&mimo, 0, 6, 1000);
    ldbm_mimo_host_write(&mimo, 1, 8, (uint32_t)(300 & 0xffff) | ((uint32_t)(-200 & 0xffff) << 16));
    ldbm_mimo_request_init(&mimo);
    zero_word(&word);
    for (n = 0; n < 400; n++) {
        ldbm_mimo_step(&mimo, &cfg, &word, x, y, &token);
        if ((mimo.events & LDBM_MIMO_RESTART) && restart_word < 0)
            restart_word = n;
    }
    expect(restart_word == 104 && mimo.restarts == 1, "one restart at the first undiscarded update");
    expect(mimo.acc_re[3][7] == 8192 * 256 && mimo.acc_re[3][8] == 1000 * 256, "yy reloaded from xx reversed");
    expect(mimo.acc_re[2][6] == -300 * 256 && mimo.acc_im[2][6] == -200 * 256, "yx reloaded from -conj(xy) reversed");
    expect(mimo.acc_re[2][7] == 0 && mimo.acc_re[0][7] == 8192 * 256, "x row kept");
    expect(mimo.drops == 0 && mimo.repeats == 0, "no shift when the restart is taken");

    mimo_settings(&cfg, 2);
    cfg.init_spike = 0;
    ldbm_mimo_init(&mimo, 16);
    ldbm_mimo_host_write(&mimo, 0, 10, 8192);
    ldbm_mimo_host_write(&mimo, 3, 10, 8192);
    ldbm_mimo_host_write(&mimo, 1, 14, 77);
    ldbm_mimo_request_init(&mimo);
    for (n = 0; n < 400; n++) {
        ldbm_mimo_step(&mimo, &cfg, &word, x, y, &token);
        if ((mimo.events & LDBM_MIMO_DROP) && drop_word < 0)
            drop_word = n;
    }
    expect(drop_word == 104 && mimo.drops == 1 && mimo.repeats == 0, "one drop brings late taps within a symbol");
    expect(mimo.acc_re[0][8] == 8192 * 256 && mimo.acc_re[3][8] == 8192 * 256 && mimo.acc_re[0][10] == 0,
           "all filters shifted down by one symbol");
    expect(mimo.acc_re[1][12] == 77 * 256 && mimo.acc_re[1][14] == 0, "the last two taps cleared");

    mimo_settings(&cfg, 2);
    cfg.init_spike = 0;
    ldbm_mimo_init(&mimo, 16);
    ldbm_mimo_host_write(&mimo, 0, 3, 8192);
    ldbm_mimo_host_write(&mimo, 3, 3, 8192);
    ldbm_mimo_request_init(&mimo);
    for (n = 0; n < 400; n++)
        ldbm_mimo_step(&mimo, &cfg, &word, x, y, &token);
    expect(mimo.repeats == 1 && mimo.drops == 0, "one repeat brings early taps within a symbol");
    expect(mimo.acc_re[0][5] == 8192 * 256 && mimo.acc_re[0][3] == 0, "all filters shifted up by one symbol");

    mimo_settings(&cfg, 2);
    cfg.centre_en = 0;
    cfg.init_spike = 0;
    ldbm_mimo_init(&mimo, 16);
    ldbm_mimo_host_write(&mimo, 0, 3, 8192);
    ldbm_mimo_request_init(&mimo);
    for (n = 0; n < 400; n++)
        ldbm_mimo_step(&mimo, &cfg, &word, x, y, &token);
    expect(mimo.repeats == 0 && mimo.restarts == 0, "no shift with EN clear and no restart in mode 2");
}

/* rows written in one mode are discarded when applied in the other */
static void test_mimo_modes(void)
{
    static ldbm_mimo mimo;
    static ldbm_word word;
    ldbm_cplx x[LDBM_MAX_SYMS];
    ldbm_cplx y[LDBM_MAX_SYMS];
    int32_t before[LDBM_MIMO_TAPS];
    ldbm_mimo_cfg cfg;
    int token;
    int held = 1;
    int moved_before = 0;
    int n;
    int j;

    mimo_settings(&cfg, 1);
    cfg.sing_thresh = 0;
    cfg.centre_en = 0;
    ldbm_mimo_init(&mimo, 16);
    for (n = 0; n < 300; n++) {
        random_word(&word, 16, 200);
        if (n == 150)
            cfg.mode = 2;
        if (n == 157)
            memcpy(before, mimo.acc_re[0], sizeof(before));
        ldbm_mimo_step(&mimo, &cfg, &word, x, y, &token);
        if (n == 157) {
            moved_before = memcmp(before, mimo.acc_re[0], sizeof(before)) != 0;
            memcpy(before, mimo.acc_re[0], sizeof(before));
        }
        if (n > 157 && n < 253)
            for (j = 0; j < LDBM_MIMO_TAPS; j++)
                held &= mimo.acc_re[0][j] == before[j];
        if (n == 253)
            expect(memcmp(before, mimo.acc_re[0], sizeof(before)) != 0,
                   "the first row written in mode 2 is applied");
    }
    expect(moved_before, "the last row applied in mode 1 changes the taps");
    expect(held, "rows in flight at a change from mode 1 to 2 are discarded");
}

/* a restart leaves as a pulse in the next clock and is counted in the clock after that */
static void test_mimo_event_clock(void)
{
    static ldbm_mimo mimo;
    static ldbm_word word;
    ldbm_cplx x[LDBM_MAX_SYMS];
    ldbm_cplx y[LDBM_MAX_SYMS];
    ldbm_mimo_cfg cfg;
    int token;
    int pulse_clock = -1;
    int count_clock = -1;
    int pulses = 0;
    int n;

    mimo_settings(&cfg, 1);
    cfg.init_spike = 0;
    ldbm_mimo_init(&mimo, 16);
    ldbm_mimo_host_write(&mimo, 0, 7, 8192);
    ldbm_mimo_host_write(&mimo, 2, 6, 8192);
    ldbm_mimo_request_init(&mimo);
    zero_word(&word);
    for (n = 0; n < 200; n++) {
        if (mimo.pulses)
            pulses++;
        if (mimo.pulses == LDBM_MIMO_RESTART && pulse_clock < 0)
            pulse_clock = n;
        if (mimo.counter[0] == 1 && count_clock < 0)
            count_clock = n;
        ldbm_mimo_step(&mimo, &cfg, &word, x, y, &token);
        ldbm_mimo_clock(&mimo);
    }
    expect(mimo.restarts == 1 && pulses == 1 && pulse_clock == 105, "restart pulse in the clock after word 104");
    expect(count_clock == 106 && mimo.counter[0] == 1 && mimo.counter[1] == 0 && mimo.counter[2] == 0,
           "restart counted one clock after its pulse");
}

/* beats completed in six clocks while the sink waits: four are held, the fifth is dropped whole */
static void test_skid(void)
{
    static ldbm_skid skid;
    static int8_t beat[LDBM_MAX_LLRS];
    int order[8];
    int taken = 0;
    int overflow_clock = -1;
    int overflows = 0;
    int n;

    ldbm_skid_init(&skid);
    for (n = 0; n < 16; n++) {
        if (skid.overflow) {
            overflows++;
            overflow_clock = n;
        }
        if (skid.count && n >= 6 && taken < 8)
            order[taken++] = skid.user[0];
        ldbm_skid_clock(&skid, n >= 6, beat, n, n < 6);
    }
    expect(overflows == 1 && overflow_clock == 6, "one overflow pulse, in the clock after the drop");
    expect(taken == 5 && order[0] == 0 && order[3] == 3 && order[4] == 5 && skid.sent == 5,
           "beat 4 dropped and beat 5 written in the clock that frees a place");
}

static void test_cpr_cordic(void)
{
    static const int32_t table[12] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5};
    int worst = 0;
    int i;

    for (i = 0; i < 12; i++)
        expect(table[i] == (int32_t)floor(65536.0 * atan(ldexp(1.0, -i)) / 6.283185307179586 + 0.5),
               "cordic constants from atan(2^-i)");
    expect(ldbm_cpr_angle(0, 0) == 18177, "an all-zero sum gives 18177");
    for (i = 0; i < 2000; i++) {
        int32_t re = random_range(-2000000, 2000000);
        int32_t im = random_range(-2000000, 2000000);
        double exact = atan2((double)im, (double)re) / 6.283185307179586 * 65536.0;
        int error = (int)((ldbm_cpr_angle(re, im) - (uint32_t)(int32_t)floor(exact + 0.5)) & 0xffff);

        if (error > 32768)
            error = 65536 - error;
        if (abs(re) + abs(im) > 4096 && error > worst)
            worst = error;
    }
    expect(worst <= 8, "cordic angle within 8 LSB of atan2");
    expect(ldbm_cpr_refined(0, 0x4000 + 100) == 100, "a quarter turn is taken off");
    expect(ldbm_cpr_refined(0x3000, 0x0800) == 0x4800, "the angle moves to the branch of theta");
    expect(ldbm_cpr_refined(0xf000, 0x0800) == 0x0800, "within an eighth of a turn across zero");
    expect(ldbm_cpr_refined(0x0100, 0xe200) == 0xe200, "an angle within an eighth is kept");
    expect(ldbm_cpr_refined(0xf000, 0x1000) == 0xd000, "an angle exactly an eighth above goes an eighth below");
}

/* 64QAM through a carrier with steps, one word per call */
static double cpr_qam64_run(int lanes, int words, const double *phase, double noise, long *slips, int *turns,
                            int thresh)
{
    static ldbm_cpr cpr;
    ldbm_cplx sent[2][LDBM_MAX_SYMS];
    ldbm_cplx previous[2][LDBM_MAX_SYMS];
    ldbm_cplx before[2][LDBM_MAX_SYMS];
    ldbm_cplx x[LDBM_MAX_SYMS];
    ldbm_cplx y[LDBM_MAX_SYMS];
    ldbm_cplx out_x[LDBM_MAX_SYMS];
    ldbm_cplx out_y[LDBM_MAX_SYMS];
    ldbm_cplx rot[LDBM_MAX_UPD];
    ldbm_cplx err_x[LDBM_MAX_UPD];
    ldbm_cplx err_y[LDBM_MAX_UPD];
    ldbm_cpr_cfg cfg = {1, 2, 7, 0};
    double worst = 0;
    int syms = lanes / 2;
    int token;
    int n;
    int k;
    int pol;

    cfg.slip_thresh = thresh;
    ldbm_cpr_init(&cpr, lanes, lanes / 4 < 16 ? lanes / 4 : 16, 0, 11);
    ldbm_cpr_commit_now(&cpr, &cfg);
    for (k = 0; k < LDBM_MAX_UPD; k++) {
        rot[k].re = 2048;
        rot[k].im = 0;
    }
    for (n = 0; n < words; n++) {
        for (pol = 0; pol < 2; pol++)
            for (k = 0; k < syms; k++) {
                ldbm_cplx *z = pol ? &y[k] : &x[k];
                double c = cos(phase[n]);
                double s = sin(phase[n]);

                before[pol][k] = previous[pol][k];
                previous[pol][k] = sent[pol][k];
                sent[pol][k].re = (2 * random_range(-4, 3) + 1) * 128;
                sent[pol][k].im = (2 * random_range(-4, 3) + 1) * 128;
                z->re = (int32_t)floor(sent[pol][k].re * c - sent[pol][k].im * s + random_gauss(noise) + 0.5);
                z->im = (int32_t)floor(sent[pol][k].im * c + sent[pol][k].re * s + random_gauss(noise) + 0.5);
            }
        if (!ldbm_cpr_step(&cpr, &cfg, x, y, rot, 0, out_x, out_y, &token, err_x, err_y))
            continue;

        /* output word n-2 against its symbols turned by the output quarter turn */
        for (pol = 0; pol < 2; pol++) {
            const ldbm_cplx *out = pol ? out_y : out_x;
            double best = 1e30;
            int turn;

            for (turn = 0; turn < 4; turn++) {
                double total = 0;

                for (k = 0; k < syms; k++) {
                    ldbm_cplx a = before[pol][k];
                    ldbm_cplx t = a;
                    int r;

                    for (r = 0; r < turn; r++) {
                        int32_t swap = t.re;

                        t.re = -t.im;
                        t.im = swap;
                    }
                    total += fabs((double)out[k].re - t.re) + fabs((double)out[k].im - t.im);
                }
                if (total < best) {
                    best = total;
                    turns[n - 2] = turn;
                }
            }
            if (best / syms > worst && n > 5 && (n + 1) % 100 > 4)
                worst = best / syms;
        }
    }
    slips[0] = cpr.slip_total[0];
    slips[1] = cpr.slip_total[1];
    return worst;
}

static void test_cpr_refinement(void)
{
    static double phase[400];
    static int turns[400];
    long slips[2];
    double worst;
    int n;

    /* a static carrier halfway between test phases, noiseless */
    for (n = 0; n < 400; n++)
        phase[n] = (17.5 / 128.0 - 0.125) * 6.283185307179586;
    worst = cpr_qam64_run(64, 60, phase, 0.0, slips, turns, 0x1c00);
    expect(worst < 6.0, "refined 64QAM output within a few LSB halfway between test phases");
    expect(slips[0] == 0 && slips[1] == 0, "no slip on a static carrier");

    /* steps of +47, -47 and +137 degrees each count once and turn the output by +90, -90 and 180 */
    for (n = 0; n < 400; n++)
        phase[n] = (10.0 + (n >= 100 ? 47.0 : 0.0) - (n >= 200 ? 47.0 : 0.0) + (n >= 300 ? 137.0 : 0.0)) *
                   6.283185307179586 / 360.0;
    worst = cpr_qam64_run(64, 400, phase, 8.0, slips, turns, 0x1c00);
    expect(slips[0] == 3 && slips[1] == 3, "three carrier steps count three slips");
    expect(turns[90] == turns[50] && turns[150] == (turns[90] + 1) % 4 && turns[250] == turns[90] &&
               turns[350] == (turns[250] + 2) % 4,
           "the output turns by +90, -90 and 180 degrees");
    expect(worst < 40.0, "output near the sent symbols between steps");

    /* THRESH 0 counts every group except the first step, above 0x2000 none */
    worst = cpr_qam64_run(64, 50, phase, 8.0, slips, turns, 0);
    expect(slips[0] == 48 * 4 - 1 && slips[1] == 48 * 4 - 1, "THRESH 0 counts every group after the first");
    worst = cpr_qam64_run(64, 400, phase, 8.0, slips, turns, 0x2001);
    expect(slips[0] == 0 && slips[1] == 0, "THRESH above 0x2000 counts none");
}

/* ramp of the scan against the phase index of the timing page */
static void test_scan_ramp(int lanes)
{
    int log2_n = 0;
    int bad = 0;
    int trial;

    while ((1 << log2_n) < 4 * lanes)
        log2_n++;
    for (trial = 0; trial < 200; trial++) {
        int disp = trial < 2 ? (trial ? -8400 : 8400) : random_range(-8400, 8400);
        int slot;

        for (slot = 0; slot < lanes / 4; slot++) {
            int64_t delta = slot - lanes / 8;
            int64_t numerator = -(int64_t)1015068 * disp * delta + ((int64_t)1 << (13 + log2_n));
            int want = (int)(ldbm_asr(numerator, 14 + log2_n) & 1023);

            bad += ldbm_scan_ramp_index(lanes, disp, slot) != want;
        }
    }
    expect(bad == 0, "scan ramp equals the timing phase index");
}

/* tone of a link of dispersion disp: P(delta) turned against the ramp of disp */
static void scan_tone_of(int lanes, int disp, int amplitude, int noise, ldbm_cplx *bins_x, ldbm_cplx *bins_y)
{
    int n = 4 * lanes;
    int slot;
    int k;

    for (k = 0; k < n; k++) {
        bins_x[k].re = random_range(-noise, noise);
        bins_x[k].im = random_range(-noise, noise);
        bins_y[k].re = random_range(-noise, noise);
        bins_y[k].im = random_range(-noise, noise);
    }
    for (slot = 0; slot < lanes / 4; slot++) {
        int delta = slot - lanes / 8;
        ldbm_cplx c;

        ldbm_sincos(ldbm_scan_ramp_index(lanes, disp, slot), &c);
        bins_x[(n - lanes + delta) % n].re += (int32_t)((int64_t)amplitude * c.re / 1024);
        bins_x[(n - lanes + delta) % n].im -= (int32_t)((int64_t)amplitude * c.im / 1024);
        bins_x[lanes + delta].re += amplitude;
        bins_y[(n - lanes + delta) % n].re += (int32_t)((int64_t)amplitude * c.re / 2048);
        bins_y[(n - lanes + delta) % n].im -= (int32_t)((int64_t)amplitude * c.im / 2048);
        bins_y[lanes + delta].re += amplitude / 2;
    }
}

static int run_scan(ldbm_scan *scan, int disp, int amplitude, int noise, int limit)
{
    static ldbm_cplx bins_x[LDBM_MAX_N];
    static ldbm_cplx bins_y[LDBM_MAX_N];
    ldbm_cplx tone[LDBM_MAX_BAND];
    int blocks;

    for (blocks = 1; blocks <= limit; blocks++) {
        scan_tone_of(scan->lanes, disp, amplitude, noise, bins_x, bins_y);
        ldbm_scan_tone(scan->lanes, bins_x, bins_y, tone);
        if (ldbm_scan_block(scan, tone))
            return blocks;
    }
    return -1;
}

static void test_scan(int lanes, int amplitude)
{
    ldbm_scan scan;
    char what[160];
    int range = ldbm_scan_range(lanes);
    int trial;

    for (trial = 0; trial < 3; trial++) {
        int disp = trial == 0 ? range - 40 * lanes / 256 : trial == 1 ? -range / 2 - 7 : random_range(-range, range);
        int blocks;

        ldbm_scan_init(&scan, lanes);
        ldbm_scan_start(&scan, 0, 150 * lanes / 256 + 1, 25 * lanes / 256 + 1);
        blocks = run_scan(&scan, disp, amplitude, 4, 100000);
        snprintf(what, sizeof(what), "L = %d scan of %d ps/nm: estimate %d after %d blocks", lanes, disp,
                 scan.estimate, blocks);
        /* only L/4 tone products are correlated, so the peak is broad at small L */
        expect(blocks > 0 && abs(scan.estimate - disp) <= range / 25, what);
        expect(blocks == ldbm_scan_length(lanes, 0, 150 * lanes / 256 + 1), "scan length in blocks");
        expect(!ldbm_scan_busy(&scan) && scan.cost > 0, "scan idle with a cost after the last block");
    }

    /* a zero tone ties every candidate, so the first of each phase wins */
    ldbm_scan_init(&scan, lanes);
    ldbm_scan_start(&scan, 0, lanes == 16 ? 0 : 150, lanes == 16 ? 0 : 25);
    expect(run_scan(&scan, 0, 0, 0, 100000) > 0 && scan.estimate == -range && scan.cost == 0,
           "a tie keeps the first candidate, step 0 taken as 1");

    /* an abandoned scan keeps the last result */
    ldbm_scan_start(&scan, 3, 150, 25);
    expect(run_scan(&scan, 100, amplitude, 4, 40) < 0 && ldbm_scan_busy(&scan), "scan runs past 40 blocks");
    ldbm_scan_abort(&scan);
    expect(!ldbm_scan_busy(&scan) && scan.estimate == -range, "abort keeps the result");
}

static void test_scan_figures(void)
{
    expect(ldbm_scan_range(16) == 525 && ldbm_scan_range(64) == 2100 && ldbm_scan_range(256) == 8400, "scan range");
    expect(ldbm_scan_blocks_log2(16, 0) == 3 && ldbm_scan_blocks_log2(64, 3) == 4 &&
               ldbm_scan_blocks_log2(256, 6) == 6 && ldbm_scan_blocks_log2(256, 9) == 9,
           "LOG2_BLOCKS floor");
    expect(ldbm_scan_length(16, 7, 150) == 2208 && ldbm_scan_length(64, 7, 150) == 2604 &&
               ldbm_scan_length(256, 7, 150) == 4060,
           "scan length with the reset settings at L = 16, 64 and 256");
    expect(2 * ldbm_scan_length(256, 8, 150) == 16056, "16,056 scan clocks at LOG2_BLOCKS 8");
    expect(ldbm_scan_length(256, 11, 150) == 36 + 2048 * 15 + 56 + 32768 &&
               ldbm_scan_length(256, 12, 150) == 36 + 4096 * 15 + 56 + 32768,
           "fine pass capped at 2^15 blocks");
}

/* fine window lo = max(W - 3 FINE, -R_s) up to min(lo + 7 FINE, R_s), seen when the fine pass starts */
static void test_scan_fine_window(int lanes, int amplitude)
{
    static ldbm_cplx bins_x[LDBM_MAX_N];
    static ldbm_cplx bins_y[LDBM_MAX_N];
    ldbm_cplx tone[LDBM_MAX_BAND];
    int range = ldbm_scan_range(lanes);
    int cut_low = 0;
    int cut_high = 0;
    int edge_winners = 0;
    int trial;

    for (trial = 0; trial < 6; trial++) {
        int disp = trial == 0 ? range : trial == 1 ? -range : random_range(-range, range);
        int fine = trial < 2 ? 25 * lanes / 256 + 1 : random_range(1, 40 * lanes / 256 + 1);
        int coarse = 150 * lanes / 256 + 1;
        int blocks = 0;
        int low;
        int high;
        int count;
        ldbm_scan scan;
        char what[200];

        ldbm_scan_init(&scan, lanes);
        ldbm_scan_start(&scan, 0, coarse, fine);
        while (scan.phase != LDBM_SCAN_FINE && blocks++ < 100000) {
            scan_tone_of(lanes, disp, amplitude, 4, bins_x, bins_y);
            ldbm_scan_tone(lanes, bins_x, bins_y, tone);
            ldbm_scan_block(&scan, tone);
        }
        low = scan.coarse_winner - 3 * fine < -range ? -range : scan.coarse_winner - 3 * fine;
        high = low + 7 * fine > range ? range : low + 7 * fine;
        count = (high - low) / fine + 1;
        snprintf(what, sizeof(what), "L = %d fine window after coarse winner %d, step %d: first %d, %d candidates",
                 lanes, scan.coarse_winner, fine, scan.first, scan.count);
        expect(scan.phase == LDBM_SCAN_FINE && scan.first == low && scan.count == count && scan.step == fine &&
                   count <= LDBM_SCAN_SLOTS && scan.first + (scan.count - 1) * fine <= range,
               what);
        cut_low += scan.coarse_winner - 3 * fine < -range;
        cut_high += low + 7 * fine > range;

        /* a winner without both neighbours is the estimate as it is */
        while (!ldbm_scan_block(&scan, tone) && blocks++ < 200000) {
            scan_tone_of(lanes, disp, amplitude, 4, bins_x, bins_y);
            ldbm_scan_tone(lanes, bins_x, bins_y, tone);
        }
        expect(scan.estimate >= -range && scan.estimate <= range, "the estimate stays in the range");
        if (scan.best_index == 0 || scan.best_index == scan.count - 1) {
            edge_winners++;
            expect(scan.estimate == scan.best_disp, "a fine winner at the window edge is not refined");
        }
    }
    expect(cut_low > 0 && cut_high > 0, "fine windows cut at both ends of the range");
    expect(edge_winners > 0, "a fine winner at the window edge drawn");
}

/* refinement against the vertex of the parabola rounded to the nearest quarter, ties towards zero */
static int refine_reference(int winner, int fine, double below, double centre, double above)
{
    double d = 2.0 * centre - below - above;
    double vertex = 4.0 * (above - below) / (2.0 * d);
    double magnitude = fabs(vertex);
    int q = magnitude > 1.5 ? 2 : magnitude > 0.5 ? 1 : 0;

    if (vertex < 0)
        q = -q;
    return winner + (int)floor(q * fine / 4.0 + 0.5);
}

static void test_scan_refine(void)
{
    int bad = 0;
    int seen[5] = {0, 0, 0, 0, 0};
    int trial;

    for (trial = 0; trial < 20000; trial++) {
        uint32_t centre = (uint32_t)random_range(1, 0x7fffffff);
        uint32_t below;
        uint32_t above;
        int fine = trial % 7 == 0 ? 1 : random_range(1, 200);
        int winner = random_range(-8400, 8400);
        int want;
        int got;

        if (trial % 3 == 0)
            centre = (uint32_t)random_range(1, 64);
        below = (uint32_t)random_range(0, (int)centre - 1);
        above = (uint32_t)random_range(0, (int)centre);
        want = refine_reference(winner, fine, below, centre, above);
        got = ldbm_scan_refine(winner, fine, below, centre, above);
        bad += got != want;
        if (fine == 4)
            seen[got - winner + 2]++;
    }
    expect(bad == 0, "scan refinement equals the rounded parabola vertex");
    expect(seen[0] > 0 && seen[1] > 0 && seen[2] > 0 && seen[3] > 0 && seen[4] > 0, "every quarter offset drawn");

    /* the thresholds themselves, as (below, centre, above) */
    expect(ldbm_scan_refine(0, 4, 10, 20, 10) == 0, "equal neighbours give the winner");
    expect(ldbm_scan_refine(0, 4, 10, 15, 12) == 0, "e = d gives q = 0");
    expect(ldbm_scan_refine(0, 4, 10, 14, 12) == 1, "e above d gives q = 1");
    expect(ldbm_scan_refine(0, 4, 10, 17, 16) == 1, "e = 3d gives q = 1");
    expect(ldbm_scan_refine(0, 4, 10, 16, 16) == 2, "e above 3d gives q = 2");
    expect(ldbm_scan_refine(0, 4, 12, 15, 10) == 0 && ldbm_scan_refine(0, 4, 12, 14, 10) == -1 &&
               ldbm_scan_refine(0, 4, 16, 17, 10) == -1 && ldbm_scan_refine(0, 4, 17, 18, 10) == -2,
           "negative thresholds mirror the positive ones");
    expect(ldbm_scan_refine(100, 25, 10, 24, 24) == 113 && ldbm_scan_refine(100, 25, 17, 18, 10) == 88,
           "half a step of 25 rounds up");
    expect(ldbm_scan_refine(100, 25, 16, 23, 10) == 94 && ldbm_scan_refine(100, 25, 10, 23, 16) == 106,
           "a quarter step of 25 rounds to the nearest");
    expect(ldbm_scan_refine(7, 0, 10, 24, 24) == 8 && ldbm_scan_refine(7, 1, 17, 18, 10) == 7,
           "a step of 0 is taken as 1");
}

/* identical blocks: the cost c_0 does not depend on the pass length, so the fine shift follows the fine length */
static void test_scan_pass_shift(int lanes, int amplitude)
{
    static ldbm_cplx bins_x[LDBM_MAX_N];
    static ldbm_cplx bins_y[LDBM_MAX_N];
    ldbm_cplx tone[LDBM_MAX_BAND];
    int results[3][3];
    int setting;

    scan_tone_of(lanes, ldbm_scan_range(lanes) / 3, amplitude, 0, bins_x, bins_y);
    ldbm_scan_tone(lanes, bins_x, bins_y, tone);
    for (setting = 0; setting < 3; setting++) {
        int log2_blocks = setting == 0 ? 0 : setting == 1 ? 6 : 12;
        ldbm_scan scan;
        int blocks = 1;

        ldbm_scan_init(&scan, lanes);
        ldbm_scan_start(&scan, log2_blocks, 150 * lanes / 256 + 1, 25 * lanes / 256 + 1);
        while (!ldbm_scan_block(&scan, tone) && blocks < 200000)
            blocks++;
        results[setting][0] = scan.estimate;
        results[setting][1] = (int)scan.cost;
        results[setting][2] = blocks == ldbm_scan_length(lanes, log2_blocks, 150 * lanes / 256 + 1);
    }
    expect(results[0][2] && results[1][2] && results[2][2], "pass lengths at LOG2_BLOCKS 0, 6 and 12");
    expect(results[0][1] > 0 && results[0][1] == results[1][1] && results[0][1] == results[2][1] &&
               results[0][0] == results[1][0] && results[0][0] == results[2][0],
           "cost and estimate of identical blocks independent of the pass length");
}

/* the estimate falls between fine candidates with the refinement */
static void test_scan_accuracy(void)
{
    ldbm_scan scan;
    char what[160];
    int off_grid = 0;
    int trial;

    for (trial = 0; trial < 6; trial++) {
        int disp = trial == 0 ? 1234 : trial == 1 ? -5012 : random_range(-8000, 8000);

        ldbm_scan_init(&scan, 256);
        ldbm_scan_start(&scan, 6, 150, 25);
        run_scan(&scan, disp, 60, 4, 10000);
        snprintf(what, sizeof(what), "L = 256 scan of %d ps/nm: estimate %d", disp, scan.estimate);
        expect(!ldbm_scan_busy(&scan) && abs(scan.estimate - disp) <= 25, what);
        off_grid += (scan.estimate - scan.first) % 25 != 0;
    }
    expect(off_grid > 0, "the refinement moves some estimates off the fine grid");
}

/* sequencer decisions on sampled inputs, scripted at L = 16, where clip counts follow their word by
   five clocks */
static ldbm_seq_in seq_in;

static void seq_run(ldbm_seq *seq, const ldbm_seq_cfg *cfg, int clocks)
{
    int c;

    for (c = 0; c < clocks; c++)
        ldbm_seq_decide(seq, cfg, &seq_in);
}

static void test_seq(void)
{
    ldbm_seq seq;
    ldbm_seq_cfg cfg;
    int k;

    ldbm_seq_init(&seq, 16);
    ldbm_seq_cfg_reset(&cfg);
    memset(&seq_in, 0, sizeof(seq_in));
    seq_in.adc_valid = 1;
    for (k = 0; k < LDBM_ADC_LANES; k++)
        seq_in.power[k] = 0x80;
    seq_in.power[2] = 0x100;

    seq_run(&seq, &cfg, 10);
    expect(seq.out.state == LDBM_SEQ_IDLE && !seq.out.tr_en, "manual mode stays in IDLE");
    seq_in.auto_mode = 1;
    seq_run(&seq, &cfg, 1);
    expect(seq.out.state == LDBM_SEQ_SIGNAL_DETECT, "AUTO starts signal detect");

    /* signal count, cleared by a clock of low power */
    seq_run(&seq, &cfg, 100);
    seq_in.power[2] = 0xff;
    seq_run(&seq, &cfg, 1);
    seq_in.power[2] = 0x100;
    seq_run(&seq, &cfg, 127);
    expect(seq.out.state == LDBM_SEQ_SIGNAL_DETECT, "127 words of signal do not end signal detect");
    seq_run(&seq, &cfg, 1);
    expect(seq.out.state == LDBM_SEQ_SIGNAL_DETECT, "the count of the 128th word decides a clock later");
    seq_run(&seq, &cfg, 1);
    expect(seq.out.state == LDBM_SEQ_CD_SCAN && seq.out.scan_start, "128 words start the scan");
    seq_run(&seq, &cfg, 1);
    expect(!seq.out.scan_start && !seq.out.bank_req, "scan start is one clock");

    /* scan result and bank update */
    seq_in.scan_done = 1;
    seq_in.scan_est = -321;
    seq_run(&seq, &cfg, 1);
    seq_in.scan_done = 0;
    expect(seq.out.bank_req && seq.out.scan_est == -321 && seq.out.state == LDBM_SEQ_CD_SCAN,
           "scan done loads the estimate and requests the bank");
    seq_run(&seq, &cfg, 5);
    seq_in.bank_done = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.bank_done = 0;
    expect(seq.out.state == LDBM_SEQ_TIMING_LOCK && seq.out.tr_en && !seq.out.bank_req && !seq.out.scan_abort,
           "bank done starts timing lock");

    /* timing windows of 64 block samples */
    seq_in.bin_valid = 1;
    seq_in.bin_half = 1;
    seq_in.tr_err = 0x1000;
    seq_run(&seq, &cfg, 63);
    expect(seq.out.state == LDBM_SEQ_TIMING_LOCK, "63 block samples are not a window");
    seq_in.tr_err = -0x1001;
    seq_run(&seq, &cfg, 1);
    seq_in.bin_half = 0;
    seq_run(&seq, &cfg, 5);
    expect(seq.out.state == LDBM_SEQ_TIMING_LOCK, "a window sum one above 32*SEQ_TR_ERR_MAX holds timing lock");
    seq_in.bin_half = 1;
    seq_in.tr_err = -0x7174;
    seq_run(&seq, &cfg, 1);
    seq_in.tr_err = 0xe74;
    seq_run(&seq, &cfg, 62);
    seq_in.bin_half = 0;
    seq_run(&seq, &cfg, 3);
    expect(seq.out.state == LDBM_SEQ_TIMING_LOCK, "the next window starts with its own sample");
    seq_in.bin_half = 1;
    seq_run(&seq, &cfg, 1);
    expect(seq.out.state == LDBM_SEQ_TIMING_LOCK, "the window count of the 64th sample decides a clock later");
    seq_run(&seq, &cfg, 1);
    expect(seq.out.state == LDBM_SEQ_CMA && seq.out.mimo_init && seq.out.mimo_mode == 1,
           "a window sum of exactly 32*SEQ_TR_ERR_MAX enters CMA despite an outlier");
    seq_in.bin_valid = 0;

    /* cma dwell restarts at a singularity restart */
    seq_run(&seq, &cfg, 3000);
    seq_in.cma_restart = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.cma_restart = 0;
    seq_run(&seq, &cfg, 4096);
    expect(seq.out.state == LDBM_SEQ_CMA && !seq.out.mimo_init, "CMA restarts its dwell");
    seq_run(&seq, &cfg, 1);
    expect(seq.out.state == LDBM_SEQ_FREQ_ACQ && seq.out.foe_en && !seq.out.cpr_en, "CMA ends after 4,096 words");

    /* a gap adds no word */
    seq_in.adc_valid = 0;
    seq_run(&seq, &cfg, 50);
    seq_in.adc_valid = 1;
    seq_run(&seq, &cfg, 256);
    expect(seq.out.state == LDBM_SEQ_FREQ_ACQ, "FREQ_ACQ counts words, not clocks");
    seq_run(&seq, &cfg, 1);
    expect(seq.out.state == LDBM_SEQ_DD && seq.out.cpr_en && seq.out.mimo_mode == 3, "QPSK goes from FREQ_ACQ to DD");

    /* dd dwell restarts at a slip */
    seq_run(&seq, &cfg, 2000);
    seq_in.slip_y = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.slip_y = 0;
    seq_run(&seq, &cfg, 2048);
    expect(seq.out.state == LDBM_SEQ_DD && !seq.out.llr_en, "DD restarts its dwell at a slip");
    seq_run(&seq, &cfg, 1);
    expect(seq.out.state == LDBM_SEQ_LOCKED && seq.out.ev_locked && seq.out.llr_en && seq.out.locked,
           "2,048 clean words lock");
    seq_run(&seq, &cfg, 1);
    expect(!seq.out.ev_locked, "lock event is one clock");

    /* clipping burst: 15 words then a clean one, then 16 */
    for (k = 0; k < LDBM_ADC_LANES; k++)
        seq_in.clip[k] = 2;
    seq_run(&seq, &cfg, 15);
    for (k = 0; k < LDBM_ADC_LANES; k++)
        seq_in.clip[k] = 1;
    seq_run(&seq, &cfg, 1);
    for (k = 0; k < LDBM_ADC_LANES; k++)
        seq_in.clip[k] = 2;
    seq_run(&seq, &cfg, 16);
    expect(seq.out.state == LDBM_SEQ_LOCKED, "15 clipped words keep the lock");
    seq_run(&seq, &cfg, 1);
    expect(seq.out.state == LDBM_SEQ_SIGNAL_DETECT && seq.out.inc_reacq && seq.out.ev_lock_lost && !seq.out.llr_en,
           "16 clipped words lose the lock");
    for (k = 0; k < LDBM_ADC_LANES; k++)
        seq_in.clip[k] = 0;

    /* signal detect times out while the power stays low */
    seq_in.power[2] = 0;
    seq_run(&seq, &cfg, 512);
    expect(seq.out.state == LDBM_SEQ_SIGNAL_DETECT && !seq.out.inc_reacq, "no time-out before 512 words");
    seq_run(&seq, &cfg, 1);
    expect(seq.out.state == LDBM_SEQ_SIGNAL_DETECT && seq.out.inc_reacq, "signal detect times out and counts");
    seq_in.power[2] = 0x100;

    /* loss of signal during the scan aborts it without a count */
    seq_run(&seq, &cfg, 129);
    expect(seq.out.state == LDBM_SEQ_CD_SCAN, "second scan");
    seq_run(&seq, &cfg, 10);
    seq_in.los = 1;
    seq_run(&seq, &cfg, 1);
    expect(seq.out.state == LDBM_SEQ_SIGNAL_DETECT && seq.out.scan_abort && !seq.out.inc_reacq,
           "loss of signal aborts the scan");
    seq_in.los = 0;

    /* a completed format change beats the time-out */
    seq_run(&seq, &cfg, 129);
    seq_in.scan_done = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.scan_done = 0;
    seq_in.bank_done = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.bank_done = 0;
    seq_in.bin_valid = seq_in.bin_half = 1;
    seq_in.tr_err = 0;
    seq_run(&seq, &cfg, 65);
    seq_in.bin_valid = seq_in.bin_half = 0;
    expect(seq.out.state == LDBM_SEQ_CMA, "third pass reaches CMA");
    cfg.timeout[LDBM_SEQ_TO_CMA] = 100;
    seq_run(&seq, &cfg, 100);
    seq_in.format_done = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.format_done = 0;
    expect(seq.out.state == LDBM_SEQ_CMA && seq.out.mimo_init && !seq.out.inc_reacq,
           "a format change in CMA restarts CMA before the time-out");
    cfg.timeout[LDBM_SEQ_TO_CMA] = 0;
    seq_run(&seq, &cfg, 4095);
    expect(seq.out.state == LDBM_SEQ_CMA, "time-out 0 never fires");
    cfg.timeout[LDBM_SEQ_TO_CMA] = 50;
    seq_run(&seq, &cfg, 1);
    expect(seq.out.state == LDBM_SEQ_SIGNAL_DETECT && seq.out.inc_reacq,
           "a time-out below the count fires in the first clock that sees it");
    cfg.timeout[LDBM_SEQ_TO_CMA] = 0;

    /* clearing AUTO returns to IDLE, and START outside IDLE is ignored */
    seq_in.auto_mode = 0;
    seq_in.host_scan_start = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.host_scan_start = 0;
    expect(seq.out.state == LDBM_SEQ_IDLE && !seq.out.tr_en && seq.out.mimo_mode == 0 && !seq.out.inc_reacq,
           "AUTO clear returns to IDLE");
    expect(!seq.out.scan_start, "START with AUTO clear outside IDLE is ignored");
    seq_run(&seq, &cfg, 1);
    expect(!seq.out.scan_start, "START outside IDLE gives no later scan start");

    /* a host scan in manual mode starts a clock after the sampled START */
    {
        ldbm_seq_out now;

        seq_in.host_scan_start = 1;
        ldbm_seq_follow(&seq, &now);
        expect(!now.scan_start && now.state == LDBM_SEQ_IDLE, "START does not pass to the scan in its own clock");
        seq_run(&seq, &cfg, 1);
        seq_in.host_scan_start = 0;
        expect(seq.out.scan_start && seq.out.state == LDBM_SEQ_IDLE, "START in IDLE starts the scan a clock later");
        seq_run(&seq, &cfg, 1);
        expect(!seq.out.scan_start, "a host scan start is one clock");
        seq_run(&seq, &cfg, 30);
        seq_in.scan_done = 1;
        seq_run(&seq, &cfg, 1);
        seq_in.scan_done = 0;
        expect(!seq.out.bank_req, "a host scan raises no bank request");
        seq_in.auto_mode = 1;
        seq_in.host_scan_start = 1;
        ldbm_seq_follow(&seq, &now);
        expect(!now.scan_start, "START is ignored in automatic mode");
        seq_run(&seq, &cfg, 1);
        seq_in.host_scan_start = 0;
    }
    expect(seq.out.state == LDBM_SEQ_SIGNAL_DETECT && !seq.out.scan_start, "START is ignored in automatic mode");

    /* bank request only while staying in CD_SCAN */
    seq_run(&seq, &cfg, 129);
    expect(seq.out.state == LDBM_SEQ_CD_SCAN && seq.out.scan_start, "fourth scan");
    seq_in.scan_done = 1;
    seq_in.scan_est = 777;
    seq_in.los = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.scan_done = 0;
    seq_in.los = 0;
    expect(seq.out.state == LDBM_SEQ_SIGNAL_DETECT && seq.out.scan_est == 777 && !seq.out.bank_req &&
               seq.out.scan_abort,
           "scan done in the first clock of CD_SCAN, as it is left, loads the estimate, raises no request "
           "and aborts");
    seq_run(&seq, &cfg, 1);
    expect(!seq.out.bank_req, "no request after leaving CD_SCAN");
    seq_run(&seq, &cfg, 129);
    expect(seq.out.state == LDBM_SEQ_CD_SCAN, "fifth scan");
    seq_run(&seq, &cfg, 2);
    seq_in.scan_done = 1;
    seq_in.scan_est = 555;
    seq_in.los = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.scan_done = 0;
    seq_in.los = 0;
    expect(seq.out.state == LDBM_SEQ_SIGNAL_DETECT && seq.out.scan_est == 555 && !seq.out.bank_req &&
               !seq.out.scan_abort,
           "scan done in a later clock of leaving CD_SCAN counts as finished and gives no abort");
    seq_run(&seq, &cfg, 129);
    expect(seq.out.state == LDBM_SEQ_CD_SCAN, "sixth scan");
    seq_in.scan_done = 1;
    seq_in.scan_est = -5;
    seq_run(&seq, &cfg, 1);
    seq_in.scan_done = 0;
    seq_run(&seq, &cfg, 3);
    expect(seq.out.bank_req && seq.out.scan_est == -5, "the request waits for the bank update");
    seq_in.los = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.los = 0;
    expect(seq.out.state == LDBM_SEQ_SIGNAL_DETECT && !seq.out.bank_req && !seq.out.scan_abort,
           "leaving CD_SCAN drops the request in the first clock of the next state");
}

static int seq_until(ldbm_seq *seq, const ldbm_seq_cfg *cfg, int state, int limit)
{
    int c;

    for (c = 0; c < limit && seq->out.state != state; c++)
        ldbm_seq_decide(seq, cfg, &seq_in);
    return seq->out.state == state;
}

/* port samples: an input reaches the decisions a clock late, scan_host_done follows scan_done */
static void test_seq_ports(void)
{
    ldbm_seq seq;
    ldbm_seq_cfg cfg;
    int c;

    ldbm_seq_init(&seq, 16);
    ldbm_seq_cfg_reset(&cfg);
    memset(&seq_in, 0, sizeof(seq_in));
    seq_in.auto_mode = 1;
    ldbm_seq_clock(&seq, &cfg, &seq_in);
    expect(seq.out.state == LDBM_SEQ_IDLE, "AUTO is not decided in the clock after it is driven");
    ldbm_seq_clock(&seq, &cfg, &seq_in);
    expect(seq.out.state == LDBM_SEQ_SIGNAL_DETECT, "AUTO leaves IDLE two clocks after it is driven");

    seq_in.auto_mode = 0;
    for (c = 0; c < 3; c++)
        ldbm_seq_clock(&seq, &cfg, &seq_in);
    expect(seq.out.state == LDBM_SEQ_IDLE, "AUTO clear returns to IDLE");
    seq_in.host_scan_start = 1;
    ldbm_seq_clock(&seq, &cfg, &seq_in);
    seq_in.host_scan_start = 0;
    expect(!seq.out.scan_start, "START is sampled before it is decided");
    ldbm_seq_clock(&seq, &cfg, &seq_in);
    expect(seq.out.scan_start, "START in IDLE starts the scan two clocks after the pulse");
    ldbm_seq_clock(&seq, &cfg, &seq_in);
    expect(!seq.out.scan_start, "a host scan start is one clock");
    for (c = 0; c < 30; c++)
        ldbm_seq_clock(&seq, &cfg, &seq_in);
    seq_in.scan_done = 1;
    seq_in.scan_est = 99;
    ldbm_seq_clock(&seq, &cfg, &seq_in);
    seq_in.scan_done = 0;
    expect(seq.out.scan_host_done && !seq.out.bank_req, "scan_host_done in the clock after scan_done");
    ldbm_seq_clock(&seq, &cfg, &seq_in);
    expect(!seq.out.scan_host_done && seq.out.scan_est == 0, "scan_host_done is one clock and a host scan keeps SCAN_EST");
}

/* the slip count restarts with the slips of the last word of a window */
static void test_seq_slip_window(void)
{
    ldbm_seq seq;
    ldbm_seq_cfg cfg;
    int k;

    ldbm_seq_init(&seq, 16);
    ldbm_seq_cfg_reset(&cfg);
    memset(&seq_in, 0, sizeof(seq_in));
    seq_in.auto_mode = 1;
    seq_in.adc_valid = 1;
    for (k = 0; k < LDBM_ADC_LANES; k++)
        seq_in.power[k] = 0x100;

    expect(seq_until(&seq, &cfg, LDBM_SEQ_CD_SCAN, 200), "walk reaches CD_SCAN");
    seq_in.scan_done = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.scan_done = 0;
    seq_in.bank_done = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.bank_done = 0;
    seq_in.bin_valid = seq_in.bin_half = 1;
    expect(seq_until(&seq, &cfg, LDBM_SEQ_CMA, 100), "walk reaches CMA");
    seq_in.bin_valid = seq_in.bin_half = 0;
    expect(seq_until(&seq, &cfg, LDBM_SEQ_LOCKED, 10000), "walk reaches LOCKED");

    seq_in.slip_x = 16;
    seq_run(&seq, &cfg, 1);
    seq_in.slip_x = 0;
    seq_in.adc_valid = 0;
    seq_run(&seq, &cfg, 7);
    seq_in.adc_valid = 1;
    seq_run(&seq, &cfg, 65534);
    expect(seq.out.state == LDBM_SEQ_LOCKED, "SEQ_SLIP_MAX slips in a window keep the lock");
    seq_in.slip_y = 17;
    seq_run(&seq, &cfg, 1);
    seq_in.slip_y = 0;
    expect(seq.out.state == LDBM_SEQ_LOCKED, "slips of the last word of a window go to the next window");
    seq_run(&seq, &cfg, 1);
    expect(seq.out.state == LDBM_SEQ_SIGNAL_DETECT && seq.out.ev_lock_lost && seq.out.inc_reacq,
           "the next window starts with the slips of the last word");
}

/* a DC update waits until word m + D_DC - 1 arrives and runs under the DC_SHIFT of that clock,
   while the freeze of word m is decided by CLIP_FREEZE when it arrives */
static void test_ingress_dc_queue(void)
{
    enum { LANES = 16, CHANGE_AT = 30, WORDS = 40 };
    static ldbm_ingress ing;
    static int64_t sums[WORDS];
    int32_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES];
    ldbm_ing_cfg cfg;
    ldbm_ing_shadow shadow;
    ldbm_ing_status status;
    ldbm_word out;
    int good = 1;
    int lane;
    int n;

    ldbm_ingress_init(&ing, LANES);
    ldbm_ing_cfg_reset(&cfg);
    ldbm_ing_shadow_reset(&shadow);
    cfg.dc_shift = 4;
    cfg.clip_freeze = 20;
    for (n = 0; n < WORDS; n++) {
        int64_t before = ing.dc[0];
        int64_t expected;
        long from = n - (LDBM_DC_DELAY - 1);

        sums[n] = 0;
        for (lane = 0; lane < LANES; lane++) {
            raw[0][lane] = random_range(-20, 60);
            raw[1][lane] = raw[2][lane] = raw[3][lane] = 0;
            /* word CHANGE_AT - 12 clips 8 samples, under the freeze limit it arrives with */
            if (n == CHANGE_AT - LDBM_DC_DELAY + 1 && lane < 8)
                raw[0][lane] = 127;
            sums[n] += raw[0][lane];
        }
        if (n == CHANGE_AT) {
            cfg.dc_shift = 6;
            cfg.clip_freeze = 2;
        }
        ldbm_ingress_step(&ing, &cfg, &shadow, (const int32_t(*)[LDBM_MAX_LANES])raw, 0, &out, &status);
        if (from < 0)
            continue;
        expected = before + sums[from] * ((int64_t)1 << (24 - 4 - cfg.dc_shift)) - ldbm_asr(before, cfg.dc_shift);
        good &= ing.dc[0] == expected;
    }
    expect(good, "DC updates run D_DC - 1 words late under that DC_SHIFT, frozen by CLIP_FREEZE at arrival");
}

/* the SNR-low input restarts the DD dwell and, in LOCKED, drops the lock */
static void test_seq_snr_low(void)
{
    ldbm_seq seq;
    ldbm_seq_cfg cfg;
    int k;

    ldbm_seq_init(&seq, 16);
    ldbm_seq_cfg_reset(&cfg);
    memset(&seq_in, 0, sizeof(seq_in));
    seq_in.auto_mode = 1;
    seq_in.adc_valid = 1;
    for (k = 0; k < LDBM_ADC_LANES; k++)
        seq_in.power[k] = 0x100;

    expect(seq_until(&seq, &cfg, LDBM_SEQ_CD_SCAN, 200), "walk reaches CD_SCAN");
    seq_in.scan_done = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.scan_done = 0;
    seq_in.bank_done = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.bank_done = 0;
    seq_in.bin_valid = seq_in.bin_half = 1;
    expect(seq_until(&seq, &cfg, LDBM_SEQ_CMA, 100), "walk reaches CMA");
    seq_in.bin_valid = seq_in.bin_half = 0;
    expect(seq_until(&seq, &cfg, LDBM_SEQ_DD, 10000), "walk reaches DD");

    seq_run(&seq, &cfg, 2000);
    seq_in.snr_low = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.snr_low = 0;
    seq_run(&seq, &cfg, 2040);
    expect(seq.out.state == LDBM_SEQ_DD, "the SNR-low input restarts the DD dwell");
    expect(seq_until(&seq, &cfg, LDBM_SEQ_LOCKED, 20), "DD locks 2,048 words after the SNR-low input");

    seq_run(&seq, &cfg, 100);
    seq_in.snr_low = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.snr_low = 0;
    expect(seq.out.state == LDBM_SEQ_SIGNAL_DETECT && seq.out.ev_lock_lost && seq.out.inc_reacq,
           "the SNR-low input in LOCKED is a loss of lock");
}

static void pmon_fill(ldbm_cplx *z, int syms, int32_t re, int32_t im)
{
    int s;

    for (s = 0; s < syms; s++) {
        z[s].re = re;
        z[s].im = im;
    }
}

static void test_pmon(void)
{
    static ldbm_cplx x[LDBM_MAX_SYMS];
    static ldbm_cplx y[LDBM_MAX_SYMS];
    ldbm_pmon pmon;
    uint32_t sig[2];
    uint32_t err[2];
    int format;
    int32_t value;
    int ends;
    int w;
    int slicer_agrees = 1;

    /* the demapper decision against the slicer of the phase search */
    for (format = 0; format < 3; format++)
        for (value = -2048; value < 2048; value++) {
            ldbm_cplx u = {value, -value - 1};
            ldbm_cplx a = ldbm_slice(u, format);

            if (a.re != ldbm_pmon_decide(u.re, format) || a.im != ldbm_pmon_decide(u.im, format))
                slicer_agrees = 0;
        }
    expect(slicer_agrees, "monitor decisions equal the CPR slicer over the 12-bit range");
    expect(ldbm_pmon_decide(0, 0) == 512 && ldbm_pmon_decide(-1, 0) == -512, "QPSK boundary goes up");
    expect(ldbm_pmon_decide(512, 1) == 768 && ldbm_pmon_decide(511, 1) == 256, "16QAM boundary at 2g goes up");
    expect(ldbm_pmon_decide(2047, 2) == 896 && ldbm_pmon_decide(-2048, 2) == -896, "64QAM outer levels");

    expect(ldbm_pmon_window_log2(16, 0) == 3 && ldbm_pmon_window_log2(256, 12) == 12 &&
               ldbm_pmon_window_log2(64, 31) == 24 && ldbm_pmon_window_log2(256, 6) == 7,
           "window length limits");

    /* one word per window, scaled by the eight symbols it holds */
    ldbm_pmon_init(&pmon, 16);
    pmon_fill(x, 8, 512, -512);
    pmon_fill(y, 8, 517, -515);
    ends = ldbm_pmon_word(&pmon, 0, x, y, 0, 0);
    expect(ends && pmon.sig[0] == 524288u * 256 && pmon.err[0] == 0, "ideal QPSK X window");
    expect(pmon.sig[1] == 524288u * 256 && pmon.err[1] == 34u * 256, "offset QPSK Y window");

    /* four words of 16QAM at n = 5, the sums truncated after the scale */
    ldbm_pmon_init(&pmon, 16);
    pmon_fill(x, 8, 250, 770);
    pmon_fill(y, 8, -1, 3);
    ends = 0;
    for (w = 0; w < 4; w++)
        ends += ldbm_pmon_word(&pmon, 5, x, y, w == 0, 1);
    expect(ends == 1 && pmon.windows == 1, "a window of 32 symbols is four words at LANES = 16");
    expect(pmon.sig[0] == (256u * 256 + 768u * 768) * 256 && pmon.err[0] == (36u + 4) * 256,
           "16QAM window scaled by 2^(8-5)");
    expect(pmon.sig[1] == (256u * 256 * 2) * 256 && pmon.err[1] == (255u * 255 + 253u * 253) * 256,
           "16QAM window at the centre");

    /* a token drops the partial window and brings the format with it */
    ldbm_pmon_init(&pmon, 16);
    pmon_fill(x, 8, 128, 128);
    pmon_fill(y, 8, 128, 128);
    ends = ldbm_pmon_word(&pmon, 4, x, y, 0, 2);
    ends += ldbm_pmon_word(&pmon, 4, x, y, 1, 2);
    expect(ends == 0, "the token word starts a new window");
    ends = ldbm_pmon_word(&pmon, 4, x, y, 0, 0);
    expect(ends == 1 && pmon.sig[0] == 2u * 128 * 128 * 256 && pmon.err[0] == 0, "64QAM slices after the token");

    /* the largest sums at n = 24 fit in 32 bits */
    ldbm_pmon_init(&pmon, 256);
    pmon_fill(x, 128, 2047, -2048);
    pmon_fill(y, 128, -2048, -2048);
    ends = 0;
    for (w = 0; w < (1 << 17); w++)
        ends += ldbm_pmon_word(&pmon, 24, x, y, w == 0, w == 0 ? 2 : 0);
    expect(ends == 1 && pmon.sig[0] == 411041792u, "largest PMON_SIG");
    ldbm_pmon_commit_now(&pmon, 0);
    ends = 0;
    for (w = 0; w < (1 << 17); w++)
        ends += ldbm_pmon_word(&pmon, 24, x, y, 0, 0);
    expect(ends == 1 && pmon.err[1] == 1207959552u, "largest PMON_ERR");

    /* the flag compares exactly */
    sig[0] = 4096;
    err[0] = 1024;
    sig[1] = 1u << 31;
    err[1] = 0;
    expect(!ldbm_pmon_snr_low(sig, err, 1024), "SNR equal to the threshold is not low");
    sig[0] = 4095;
    expect(ldbm_pmon_snr_low(sig, err, 1024), "SNR just below the threshold is low");
    sig[0] = 0xffffffffu;
    err[0] = 0xffffffffu;
    expect(!ldbm_pmon_snr_low(sig, err, 256) && ldbm_pmon_snr_low(sig, err, 257), "40 and 48-bit products");
}

static void cap_clock(ldbm_capture *cap, ldbm_capture_in *in, long clock, int valid)
{
    in->clock = clock;
    in->valid = valid;
    ldbm_capture_clock(cap, in);
    in->write = in->start = 0;
    in->lock_lost = in->cma_restart = in->slip = 0;
}

static void test_capture(void)
{
    static ldbm_cplx x[LDBM_MAX_LANES];
    static ldbm_cplx y[LDBM_MAX_LANES];
    static int8_t llr[LDBM_MAX_LLRS];
    ldbm_capture cap;
    ldbm_capture_in in;
    long clock;
    int rows[LDBM_CAP_WORDS];
    int row;
    int error;
    int lane;

    expect(ldbm_capture_levels(16) == 2 && ldbm_capture_levels(64) == 3 && ldbm_capture_levels(256) == 4,
           "read-out levels");

    /* entries */
    memset(x, 0, sizeof(x));
    memset(y, 0, sizeof(y));
    x[3].re = -512;
    x[3].im = 511;
    y[3].re = -2047;
    y[3].im = 2047;
    expect(ldbm_capture_entry(LDBM_CAP_ING, 16, 0, x, y, llr, 0, 3) == (0xe00u | (0x1ffu << 12)),
           "10-bit sample sign-extended");
    expect(ldbm_capture_entry(LDBM_CAP_CPR, 16, 1, x, y, llr, 0, 3) == (0x801u | (0x7ffu << 12)),
           "12-bit symbol as it is");
    x[9].re = 5;
    expect(ldbm_capture_entry(LDBM_CAP_FOE, 16, 0, x, y, llr, 0, 9) == 0 &&
               ldbm_capture_entry(LDBM_CAP_SEC0 + 5, 16, 0, x, y, llr, 0, 9) == 5,
           "symbol entries stop at LANES/2");
    expect(ldbm_capture_entry(LDBM_CAP_ADC, 16, 0, x, y, llr, 0, 16) == 0 &&
               ldbm_capture_entry(LDBM_CAP_ADC + 1, 16, 0, x, y, llr, 0, 3) == 0,
           "lanes past LANES and reserved taps read zero");
    for (lane = 0; lane < 6 * 16; lane++)
        llr[lane] = (int8_t)(lane % 31 - 15);
    expect(ldbm_capture_entry(LDBM_CAP_LLR, 16, 0, x, y, llr, 0, 1) ==
               ((uint32_t)(-11 & 31) | ((uint32_t)(-10 & 31) << 5) | ((uint32_t)(-9 & 31) << 10) |
                ((uint32_t)(-8 & 31) << 15)),
           "LLRs 4 to 7 of X");
    expect(ldbm_capture_entry(LDBM_CAP_LLR, 16, 1, x, y, llr, 0, 0) ==
               ((uint32_t)(16 - 15) | ((uint32_t)(17 - 15) << 5) | ((uint32_t)(18 - 15) << 10) |
                ((uint32_t)(19 - 15) << 15)),
           "QPSK Y starts after 16 LLRs of X");
    expect((ldbm_capture_entry(LDBM_CAP_LLR, 16, 1, x, y, llr, 2, 0) & 31) == (uint32_t)((48 % 31 - 15) & 31) &&
               ldbm_capture_entry(LDBM_CAP_LLR, 16, 0, x, y, llr, 2, 12) == 0 &&
               ldbm_capture_entry(LDBM_CAP_LLR, 16, 0, x, y, llr, 1, 8) == 0 &&
               ldbm_capture_entry(LDBM_CAP_LLR, 16, 0, x, y, llr, 0, 4) == 0,
           "LLR entries end at B*LANES/8");

    /* immediate start on a settled chain, a word every third clock */
    ldbm_capture_init(&cap, 16);
    memset(&in, 0, sizeof(in));
    in.write = 1;
    in.tap = LDBM_CAP_MIMO;
    cap_clock(&cap, &in, 50, 1);
    expect(!cap.busy && cap.ctrl_tap == LDBM_CAP_MIMO && cap.settle_clock == 68, "a tap written without START");
    for (clock = 51; clock < 100; clock++)
        cap_clock(&cap, &in, clock, 1);
    in.start = 1;
    cap_clock(&cap, &in, 100, 1);
    expect(cap.busy && !cap.done, "busy from the clock after START");
    row = 0;
    for (clock = 101; clock < 400; clock++) {
        in.clock = clock;
        in.valid = clock % 3 == 0;
        row = ldbm_capture_clock(&cap, &in);
        if (row >= 0)
            rows[row] = (int)clock;
        if (cap.done)
            break;
    }
    expect(rows[0] == 102 && rows[63] == 102 + 63 * 3, "first word in s+2, gaps skipped");
    expect(cap.done && !cap.busy && clock == rows[63] + 5 && cap.ev_done,
           "the completion pulse in c+5 at the MIMO output, done seen from c+6");
    (void)ldbm_capture_read(&cap, 0, 0, &error);
    expect(!error, "read-out after done");

    /* START in clock c+D wins over the completion */
    in.start = 1;
    in.trig = 0;
    cap_clock(&cap, &in, 500, 0);
    for (clock = 501; clock < 566; clock++)
        cap_clock(&cap, &in, clock, 1);
    expect(cap.state == LDBM_CAP_FINISH && cap.last_clock == 565, "64 words by clock 565");
    for (clock = 566; clock < 570; clock++)
        cap_clock(&cap, &in, clock, 1);
    in.start = 1;
    cap_clock(&cap, &in, 570, 1);
    expect(cap.busy && !cap.done && !cap.ev_done, "START in the completion clock wins");
    (void)ldbm_capture_read(&cap, 0, 0, &error);
    expect(error, "read while busy is refused");

    /* a change while busy is refused, with or without START; the same tap stores TRIG only */
    for (clock = 571; clock < 580; clock++)
        cap_clock(&cap, &in, clock, 1);
    in.write = 1;
    in.tap = LDBM_CAP_CPR;
    cap_clock(&cap, &in, 580, 1);
    expect(cap.refused && cap.ctrl_tap == LDBM_CAP_MIMO && cap.settle_clock == 68, "tap change refused");
    cap_clock(&cap, &in, 581, 1);
    in.write = 1;
    in.start = 1;
    in.tap = LDBM_CAP_MIMO;
    in.pol = 1;
    cap_clock(&cap, &in, 582, 1);
    expect(cap.refused && cap.ctrl_pol == 0 && cap.words == 11 && cap.first_clock == 572,
           "polarization change with START refused, the capture continues");
    cap_clock(&cap, &in, 583, 1);
    in.write = 1;
    in.pol = 0;
    in.trig = 4;
    cap_clock(&cap, &in, 584, 1);
    expect(!cap.refused && cap.ctrl_trig == 4 && cap.trig == 0 && cap.words == 13, "TRIG stored during a capture");
    in.trig = 0;
    for (clock = 585; !cap.done; clock++)
        cap_clock(&cap, &in, clock, 1);

    /* a change then START in the next clock waits for the settled chain, deepest and shallowest tap */
    in.write = 1;
    in.tap = LDBM_CAP_ADC;
    cap_clock(&cap, &in, 700, 1);
    expect(!cap.refused && cap.settle_clock == 718, "tap change accepted while done");
    in.start = 1;
    cap_clock(&cap, &in, 701, 1);
    expect(cap.busy && cap.first_clock == 720, "START held until w+18");
    for (clock = 702; !cap.done; clock++) {
        in.clock = clock;
        row = ldbm_capture_clock(&cap, &in);
        if (row >= 0)
            rows[row] = (int)clock;
        in.write = 0;
    }
    expect(rows[0] == 720 && rows[63] == 783 && clock == 783 + 14 + 1, "ADC input words from w+20, done in c+15");
    in.write = 1;
    in.start = 1;
    in.tap = LDBM_CAP_CPR;
    in.pol = 1;
    cap_clock(&cap, &in, 900, 1);
    expect(cap.busy && cap.first_clock == 920 && cap.ctrl_pol == 1, "change and START in one write");
    for (clock = 901; !cap.done; clock++)
        cap_clock(&cap, &in, clock, 1);
    expect(clock == 983 + 3 + 1, "CPR output done in c+4");

    /* reset counts as a change in the first clock after it */
    ldbm_capture_reset(&cap);
    in.write = 1;
    in.start = 1;
    in.tap = 0;
    in.pol = 0;
    cap_clock(&cap, &in, 1000, 1);
    expect(cap.busy && cap.first_clock == 1020 && cap.ctrl_tap == 0, "START in the first clock after reset held");
    in.write = 0;

    /* loss of signal already high when armed fires only at the next rise */
    ldbm_capture_init(&cap, 16);
    memset(&in, 0, sizeof(in));
    in.los = 1;
    cap_clock(&cap, &in, 10, 1);
    in.start = 1;
    in.trig = 1;
    cap_clock(&cap, &in, 11, 1);
    in.trig = 1;
    for (clock = 12; clock < 30; clock++)
        cap_clock(&cap, &in, clock, 1);
    expect(cap.state == LDBM_CAP_ARMED, "a held loss of signal does not fire");
    in.los = 0;
    cap_clock(&cap, &in, 30, 1);
    in.los = 1;
    cap_clock(&cap, &in, 31, 1);
    expect(cap.state == LDBM_CAP_WAIT && cap.first_clock == 33, "rise fires, words from e+2");
    in.cma_restart = 1;
    cap_clock(&cap, &in, 32, 1);
    cap_clock(&cap, &in, 33, 1);
    expect(cap.words == 1 && cap.first_clock == 33, "events during the capture are ignored");

    /* an armed capture ignores events it was not set for */
    ldbm_capture_init(&cap, 16);
    memset(&in, 0, sizeof(in));
    in.start = 1;
    in.trig = 8;
    cap_clock(&cap, &in, 5, 1);
    in.slip = 1;
    cap_clock(&cap, &in, 23, 1);
    expect(cap.state == LDBM_CAP_ARMED, "no event taken before the chain has settled");
    in.cma_restart = 1;
    in.lock_lost = 1;
    cap_clock(&cap, &in, 24, 1);
    expect(cap.state == LDBM_CAP_ARMED, "lock loss and restart do not fire a slip trigger");
    in.slip = 1;
    cap_clock(&cap, &in, 25, 1);
    expect(cap.state == LDBM_CAP_WAIT && cap.first_clock == 27, "slip fires");
    ldbm_capture_reset(&cap);
    (void)ldbm_capture_read(&cap, 0, 0, &error);
    expect(!cap.busy && !cap.done && !error, "reset clears busy and done");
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
    test_cd_reset(16);
    test_cd_reset(256);
    test_round_trip(64, 50.2);
    test_round_trip(256, 41.2);
    test_ingress_identity(16);
    test_ingress_identity(256);
    test_mimo_rings();
    test_mimo_checks();
    test_mimo_sing_range();
    test_mimo_actions();
    test_mimo_modes();
    test_mimo_event_clock();
    test_skid();
    test_cpr_cordic();
    test_cpr_refinement();
    test_chain(16);
    test_chain(64);
    test_chain(256);
    test_scan_ramp(16);
    test_scan_ramp(256);
    test_scan_figures();
    test_scan_refine();
    test_scan_fine_window(16, 400);
    test_scan_fine_window(256, 60);
    test_scan_pass_shift(16, 400);
    test_scan_pass_shift(64, 150);
    test_scan_accuracy();
    test_scan(16, 400);
    test_scan(64, 150);
    test_scan(256, 60);
    test_seq();
    test_seq_ports();
    test_seq_slip_window();
    test_ingress_iq_switch();
    test_seq_snr_low();
    test_ingress_dc_queue();
    test_pmon();
    test_capture();
    printf("model self-test: %d checks, %d failures\n", checks, failures);
    return failures ? -failures : checks;
}

#ifdef __cplusplus
}
#endif
