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
            int64_t numerator = (int64_t)1015068 * disp * delta + ((int64_t)1 << (13 + log2_n));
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
        expect(blocks == ldbm_scan_length(lanes, 0, 150 * lanes / 256 + 1, 25 * lanes / 256 + 1, scan.coarse_winner),
               "scan length in blocks");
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
    expect(ldbm_scan_length(256, 6, 150, 25, 5000) == 1180, "1,180 blocks at L = 256 with the reset steps");
}

/* sequencer, scripted at L = 16, where clip counts follow their word by five clocks */
static ldbm_seq_in seq_in;

static void seq_run(ldbm_seq *seq, const ldbm_seq_cfg *cfg, int clocks)
{
    int c;

    for (c = 0; c < clocks; c++)
        ldbm_seq_clock(seq, cfg, &seq_in);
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

    /* timing count over block samples */
    seq_in.bin_valid = 1;
    seq_in.bin_half = 1;
    seq_in.tr_err = 0x1000;
    seq_run(&seq, &cfg, 63);
    seq_in.tr_err = -0x1001;
    seq_run(&seq, &cfg, 1);
    seq_in.tr_err = -0x1000;
    seq_in.bin_half = 0;
    seq_run(&seq, &cfg, 5);
    seq_in.bin_half = 1;
    seq_run(&seq, &cfg, 64);
    expect(seq.out.state == LDBM_SEQ_TIMING_LOCK, "timing count restarts at a large error");
    seq_run(&seq, &cfg, 1);
    expect(seq.out.state == LDBM_SEQ_CMA && seq.out.mimo_init && seq.out.mimo_mode == 1, "64 blocks enter CMA");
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

    /* clearing AUTO returns to IDLE */
    seq_in.auto_mode = 0;
    seq_run(&seq, &cfg, 1);
    expect(seq.out.state == LDBM_SEQ_IDLE && !seq.out.tr_en && seq.out.mimo_mode == 0 && !seq.out.inc_reacq,
           "AUTO clear returns to IDLE");

    /* a host scan in manual mode ends with scan_host_done */
    seq_in.host_scan_start = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.host_scan_start = 0;
    expect(seq.out.scan_start && seq.out.state == LDBM_SEQ_IDLE, "START passes to the scan in manual mode");
    seq_run(&seq, &cfg, 30);
    seq_in.scan_done = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.scan_done = 0;
    expect(seq.out.scan_host_done && !seq.out.bank_req, "the host scan ends with scan_host_done");
    seq_run(&seq, &cfg, 1);
    expect(!seq.out.scan_host_done, "scan_host_done is one clock");
    seq_in.auto_mode = 1;
    seq_in.host_scan_start = 1;
    seq_run(&seq, &cfg, 1);
    seq_in.host_scan_start = 0;
    expect(!seq.out.scan_start && seq.out.state == LDBM_SEQ_SIGNAL_DETECT, "START is ignored in automatic mode");
}

int ldbm_selftest(void)
{
    checks = 0;
    failures = 0;
    test_rounding();
    test_fir_centre(16);
    test_fir_centre(64);
    test_bypass(16);
    test_round_trip(64, 53.7);
    test_round_trip(256, 43.0);
    test_ingress_identity(16);
    test_ingress_identity(256);
    test_chain(16);
    test_chain(64);
    test_chain(256);
    test_scan_ramp(16);
    test_scan_ramp(256);
    test_scan_figures();
    test_scan(16, 400);
    test_scan(64, 150);
    test_scan(256, 60);
    test_seq();
    printf("model self-test: %d checks, %d failures\n", checks, failures);
    return failures ? -failures : checks;
}

#ifdef __cplusplus
}
#endif
