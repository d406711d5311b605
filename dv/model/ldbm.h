#ifndef LDBM_H
#define LDBM_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LDBM_MAX_LANES 256
#define LDBM_SECTIONS 6
#define LDBM_SEC_TAPS 13

typedef struct {
    int32_t re;
    int32_t im;
} ldbm_cplx;

/* one boundary word of both polarizations */
typedef struct {
    int valid;
    int token;
    ldbm_cplx x[LDBM_MAX_LANES];
    ldbm_cplx y[LDBM_MAX_LANES];
} ldbm_word;

/* previous and current word of a unit with one word of look-ahead */
typedef struct {
    int count;
    ldbm_word prev;
    ldbm_word cur;
} ldbm_lookahead;

void ldbm_lookahead_init(ldbm_lookahead *hold, int lanes);
void ldbm_lookahead_advance(ldbm_lookahead *hold, const ldbm_word *in);
void ldbm_lookahead_drop_token(ldbm_lookahead *hold);

/* arithmetic */
int32_t ldbm_sat(int64_t value, int width);
int32_t ldbm_round(int64_t value, int shift, int width);
int64_t ldbm_asr(int64_t value, int shift);
int64_t ldbm_sext(uint64_t value, int width);
ldbm_cplx ldbm_cround(int64_t re, int64_t im, int shift, int width);
int32_t ldbm_round_even(int64_t value, int shift, int width);
ldbm_cplx ldbm_cround_even(int64_t re, int64_t im, int shift, int width);

/* packed buses: lane l has I at [2*W*l +: W] and Q at [2*W*l+W +: W] */
void ldbm_unpack_bus(const uint32_t *bus, int lanes, int width, ldbm_cplx *out);
void ldbm_pack_bus(const ldbm_cplx *in, int lanes, int width, uint32_t *bus);
uint64_t ldbm_get_bits(const uint32_t *bus, int lsb, int width);
void ldbm_put_bits(uint32_t *bus, int lsb, int width, uint64_t value);

/* forward and inverse FFT of one polarization */
#define LDBM_MAX_N (4 * LDBM_MAX_LANES)

typedef struct {
    int lanes;
    int odd;
    int even_token;
    ldbm_cplx overlap[2 * LDBM_MAX_LANES];
    ldbm_cplx even[LDBM_MAX_LANES];
    ldbm_cplx block[LDBM_MAX_N];
} ldbm_fft;

void ldbm_twiddle(int entry, ldbm_cplx *w);
void ldbm_fft_block(int n, const ldbm_cplx *x, ldbm_cplx *bins);
void ldbm_ifft_block(int n, const ldbm_cplx *bins, ldbm_cplx *y);
void ldbm_fft_init(ldbm_fft *fft, int lanes);
int ldbm_fft_step(ldbm_fft *fft, const ldbm_cplx *word, int token, ldbm_cplx *bins, int *token_out);
void ldbm_fft_bin_word(const ldbm_cplx *bins, int lanes, int half, int word, ldbm_cplx *out);
void ldbm_fft_bin_unword(const ldbm_cplx *in, int lanes, int half, int word, ldbm_cplx *bins);

/* sample ingress */
#define LDBM_ADC_LANES 4
#define LDBM_SKEW_TAPS 8
#define LDBM_DC_DELAY 13
#define LDBM_IQ_DELAY 19
#define LDBM_HISTORY 32

typedef struct {
    int delay[LDBM_ADC_LANES];
    int32_t coef[LDBM_ADC_LANES][LDBM_SKEW_TAPS];
} ldbm_ing_shadow;

typedef struct {
    int dc_en;
    int iq_en;
    int iq_adapt;
    int dc_shift;
    int iq_shift;
    int clip_freeze;
    int log2_words;
    int los_thresh;
    int los_words;
    int host_gain[2];
    int host_phase[2];
} ldbm_ing_cfg;

typedef struct {
    int clip[LDBM_ADC_LANES];
    int power_ready;
    int32_t power[LDBM_ADC_LANES];
    int los;
} ldbm_ing_status;

typedef struct {
    int lanes;
    int log2_lanes;
    ldbm_ing_shadow active;
    long words;
    int32_t d_prev[LDBM_ADC_LANES][LDBM_MAX_LANES];
    int32_t d_cur[LDBM_ADC_LANES][LDBM_MAX_LANES];
    int token_cur;
    int clip_total_cur;
    int frozen_cur;
    int64_t dc[LDBM_ADC_LANES];
    int64_t dc_after[LDBM_HISTORY][LDBM_ADC_LANES];
    int64_t dc_sum[LDBM_HISTORY][LDBM_ADC_LANES];
    int dc_clip[LDBM_HISTORY];
    int64_t gain_acc[2];
    int64_t phase_acc[2];
    int64_t gain_sum[LDBM_HISTORY][2];
    int64_t phase_sum[LDBM_HISTORY][2];
    int step_frozen[LDBM_HISTORY];
    int step_shift[LDBM_HISTORY];
    long outputs;
    int window_words;
    int window_fill;
    int64_t power_sum[LDBM_ADC_LANES];
    int32_t power[LDBM_ADC_LANES];
    int low_windows;
    int los;
} ldbm_ingress;

void ldbm_ing_shadow_reset(ldbm_ing_shadow *shadow);
void ldbm_ing_cfg_reset(ldbm_ing_cfg *cfg);
void ldbm_ingress_init(ldbm_ingress *ing, int lanes);
int ldbm_ingress_step(ldbm_ingress *ing, const ldbm_ing_cfg *cfg, const ldbm_ing_shadow *shadow,
                      const int32_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES], int token, ldbm_word *out,
                      ldbm_ing_status *status);
void ldbm_ingress_commit_now(ldbm_ingress *ing, const ldbm_ing_shadow *shadow);
void ldbm_ingress_idle(ldbm_ingress *ing, const ldbm_ing_cfg *cfg);
void ldbm_ingress_iq_shift(ldbm_ingress *ing, long word, int shift);
int32_t ldbm_ingress_dc_readback(int64_t state);

/* bulk cd compensator */
#define LDBM_BANK_MAX (2 * LDBM_MAX_LANES + 1)

typedef struct {
    int trim;
    int edge;
} ldbm_cd_shadow;

typedef struct {
    int lanes;
    ldbm_fft fft_x;
    ldbm_fft fft_y;
    ldbm_cplx bank[2][LDBM_BANK_MAX];
    int bank_disp[2];
    int select;
    int written;
    int all_pass;
    int swap_pending;
    int trim;
    int edge;
} ldbm_cd;

void ldbm_sincos(int index, ldbm_cplx *value);
void ldbm_cd_bank_values(int lanes, int disp, ldbm_cplx *bank);
void ldbm_cd_coefficients(const ldbm_cd *cd, ldbm_cplx *coef);
void ldbm_cd_init(ldbm_cd *cd, int lanes);
void ldbm_cd_gen_start(ldbm_cd *cd);
void ldbm_cd_gen_done(ldbm_cd *cd, int disp);
void ldbm_cd_commit_now(ldbm_cd *cd, const ldbm_cd_shadow *shadow);
void ldbm_cd_swap(ldbm_cd *cd);
int ldbm_cd_step(ldbm_cd *cd, const ldbm_cd_shadow *shadow, const ldbm_word *in, ldbm_word out[2],
                 ldbm_cplx *bins_x, ldbm_cplx *bins_y);

/* carrier phase recovery */
#define LDBM_MAX_SYMS (LDBM_MAX_LANES / 2)
#define LDBM_MAX_GROUPS (LDBM_MAX_SYMS / 8)
#define LDBM_MAX_UPD 64
#define LDBM_PHASES 32

typedef struct {
    int cpr_en;
    int format;
    int m1;
    int slip_thresh;
} ldbm_cpr_cfg;

typedef struct {
    int valid;
    int token;
    int format;
    ldbm_cplx sym[2][LDBM_MAX_SYMS];
    ldbm_cplx rot[LDBM_MAX_UPD];
    uint32_t group_sum[2][LDBM_MAX_GROUPS][LDBM_PHASES];
    ldbm_cplx refine_sum[2][LDBM_MAX_GROUPS];
    uint32_t theta[2][LDBM_MAX_GROUPS];
    int slips[2];
    int window;
} ldbm_cpr_word;

typedef struct {
    int lanes;
    int upd;
    int upd_first;
    int rot_shift;
    int format;
    int m1;
    int count;
    ldbm_cpr_word prev;
    ldbm_cpr_word held;
    ldbm_cpr_word cur;
    uint32_t theta[2];
    int last_index[2];
    int first_step_done;
    int slips[2];
    long slip_total[2];
    int ft_inc;
    int ft_valid;
    uint32_t applied[2][LDBM_MAX_GROUPS];
} ldbm_cpr;

void ldbm_cpr_init(ldbm_cpr *cpr, int lanes, int upd, int upd_first, int rot_shift);
void ldbm_cpr_commit_now(ldbm_cpr *cpr, const ldbm_cpr_cfg *cfg);
int ldbm_cpr_step(ldbm_cpr *cpr, const ldbm_cpr_cfg *cfg, const ldbm_cplx *x, const ldbm_cplx *y,
                  const ldbm_cplx *rot, int token, ldbm_cplx *x_out, ldbm_cplx *y_out, int *token_out,
                  ldbm_cplx *err_x, ldbm_cplx *err_y);
ldbm_cplx ldbm_slice(ldbm_cplx u, int format);
uint32_t ldbm_cpr_angle(int32_t re, int32_t im);
uint32_t ldbm_cpr_refined(uint32_t theta, uint32_t angle);

/* soft demapper and packer */
#define LDBM_MAX_LLRS (6 * LDBM_MAX_LANES)

typedef struct {
    int format;
    int scale;
} ldbm_demap_cfg;

typedef struct {
    int lanes;
    int format;
    int scale;
} ldbm_demap;

typedef struct {
    int lanes;
    int enabled;
    int chunks;
    int first;
    int8_t beat[LDBM_MAX_LLRS];
    int partial_drops;
} ldbm_pack;

void ldbm_demap_init(ldbm_demap *demap, int lanes);
void ldbm_demap_commit_now(ldbm_demap *demap, const ldbm_demap_cfg *cfg);
void ldbm_demap_step(ldbm_demap *demap, const ldbm_demap_cfg *cfg, const ldbm_cplx *x, const ldbm_cplx *y,
                     int token, int8_t *llr, int *format);
int32_t ldbm_llr(int32_t value, int format, int bit, int scale);
void ldbm_pack_init(ldbm_pack *pack, int lanes);
int ldbm_pack_enable(ldbm_pack *pack, int enable);
int ldbm_pack_step(ldbm_pack *pack, const int8_t *llr, int format, int8_t *beat, int *user);

/* output fifo behind the packer */
#define LDBM_SKID_BEATS 4

typedef struct {
    int count;
    int8_t beat[LDBM_SKID_BEATS][LDBM_MAX_LLRS];
    int user[LDBM_SKID_BEATS];
    int write;
    int8_t write_beat[LDBM_MAX_LLRS];
    int write_user;
    int overflow;
    long sent;
    long dropped[4];
} ldbm_skid;

void ldbm_skid_init(ldbm_skid *skid);
int ldbm_skid_clock(ldbm_skid *skid, int ready, const int8_t *beat, int user, int complete);

/* packer and skid FIFO clocked by the top-level testbench */
void *ldbm_flow_new(int lanes);
void ldbm_flow_reset(void *handle);
int ldbm_flow_head(void *handle, int *number, int *overflow);
void ldbm_flow_clock(void *handle, int enable, int valid, int format, int ready);
int ldbm_flow_dropped(void *handle);

/* frequency offset */
#define LDBM_FOE_DELAY 35
#define LDBM_FOE_QUEUE 64
#define LDBM_FOE_D_FT 60
#define LDBM_FOE_TRACK_MAX 96
#define LDBM_FOE_CORRECTIONS 256

typedef struct {
    int foe_en;
    int log2_avg;
    int gain_shift;
    int acq;
    int track;
    int freeze;
    int track_gain;
} ldbm_foe_cfg;

typedef struct {
    int due;
    int32_t estimate;
    int32_t difference;
    int gain_shift;
} ldbm_foe_update;

typedef struct {
    int lanes;
    int upd;
    long words;
    uint32_t phase;
    uint32_t freq;
    uint32_t freq_used[LDBM_FOE_QUEUE];
    int32_t estimate;
    int block_count;
    int64_t block_sum_re;
    int64_t block_sum_im;
    ldbm_cplx last[2];
    int write_pending;
    uint32_t write_value;
    long discard_word;
    ldbm_foe_update queue[LDBM_FOE_QUEUE];
    int queued;
    uint32_t frac;
    int hold;
    uint32_t track_sum;
    int32_t correction[LDBM_FOE_CORRECTIONS];
    long corrections;
    long late_corrections;
    long applied_corrections;
} ldbm_foe;

void ldbm_foe_init(ldbm_foe *foe, int lanes, int upd);
void ldbm_foe_write(ldbm_foe *foe, uint32_t freq);
void ldbm_foe_increment(ldbm_foe *foe, int increment, int gain);
void ldbm_foe_step(ldbm_foe *foe, const ldbm_foe_cfg *cfg, const ldbm_cplx *x, const ldbm_cplx *y,
                   ldbm_cplx *x_out, ldbm_cplx *y_out, ldbm_cplx *rot);
int32_t ldbm_cordic_angle(int64_t x, int64_t y);

/* 2x2 mimo equalizer */
#define LDBM_MIMO_TAPS 15
#define LDBM_MIMO_CENTRE 7
#define LDBM_MIMO_D_UPD 103
#define LDBM_MIMO_DEPTH 128
#define LDBM_MIMO_MAX_UPD 16

#define LDBM_MIMO_CHECK_DELAY 14
#define LDBM_MIMO_THRESH_DELAY 11
#define LDBM_MIMO_DC_DELAY 16
#define LDBM_MIMO_DC_THRESH_DELAY 13
#define LDBM_MIMO_BIN_DELAY 18
#define LDBM_MIMO_BIN_THRESH_DELAY 15
#define LDBM_MIMO_SNAPSHOTS 32
#define LDBM_MIMO_CUT64 1736704
#define LDBM_MIMO_R16 865075
#define LDBM_MIMO_CUT16 1409024
#define LDBM_MIMO_PULL16 (-256)

typedef struct {
    int taps;
    int mode;
    int mu_shift;
    int init_spike;
    uint32_t cma_r2;
    int format;
    int sing_thresh;
    int centre_thresh;
    int centre_en;
} ldbm_mimo_cfg;

typedef struct {
    ldbm_cplx window[2][2 * LDBM_MIMO_MAX_UPD + 13];
    ldbm_cplx z[2][LDBM_MIMO_MAX_UPD];
    ldbm_cplx dd[2][LDBM_MIMO_MAX_UPD];
    int dd_valid;
    int radius_kind;
    uint32_t r2;
    int format;
    int token;
    int mode;
    int mu_shift;
} ldbm_mimo_row;

/* stored taps (a >>> 8) and the thresholds of one tap check, sing_thresh for bin 0 and bin_thresh for bins + and - */
typedef struct {
    int32_t re[4][LDBM_MIMO_TAPS];
    int32_t im[4][LDBM_MIMO_TAPS];
    int sing_thresh;
    int bin_thresh;
    int centre_thresh;
    int centre_en;
} ldbm_mimo_snapshot;

enum { LDBM_MIMO_RESTART = 1, LDBM_MIMO_DROP = 2, LDBM_MIMO_REPEAT = 4 };

typedef struct {
    int lanes;
    int upd;
    int taps;
    int count;
    long outputs;
    long dd_words;
    long first_update;
    int init_pending;
    int format;
    long inputs;
    int events;
    int taken;
    int pulses;
    long restarts;
    long drops;
    long repeats;
    long counter[3];
    ldbm_mimo_snapshot snapshot[LDBM_MIMO_SNAPSHOTS];
    ldbm_lookahead hold;
    int32_t acc_re[4][LDBM_MIMO_TAPS];
    int32_t acc_im[4][LDBM_MIMO_TAPS];
    int32_t host_re[4][LDBM_MIMO_TAPS];
    int32_t host_im[4][LDBM_MIMO_TAPS];
    ldbm_mimo_row rows[LDBM_MIMO_DEPTH];
} ldbm_mimo;

int ldbm_mimo_tap_count(int taps);
void ldbm_mimo_init(ldbm_mimo *mimo, int lanes);
void ldbm_mimo_request_init(ldbm_mimo *mimo);
void ldbm_mimo_host_write(ldbm_mimo *mimo, int filter, int tap, uint32_t value);
void ldbm_mimo_commit_now(ldbm_mimo *mimo, const ldbm_mimo_cfg *cfg);
void ldbm_mimo_dd_error(ldbm_mimo *mimo, const ldbm_cplx *err_x, const ldbm_cplx *err_y);
int ldbm_mimo_step(ldbm_mimo *mimo, const ldbm_mimo_cfg *cfg, const ldbm_word *in, ldbm_cplx *x_out,
                   ldbm_cplx *y_out, int *token_out);
void ldbm_mimo_row_cfg(ldbm_mimo *mimo, long word, int mode, uint32_t r2);
void ldbm_mimo_leave(ldbm_mimo *mimo, long word, int format);
void ldbm_mimo_clock(ldbm_mimo *mimo);
uint32_t ldbm_mimo_ring(uint32_t power, int format);
uint32_t ldbm_mimo_target(uint32_t power, int format);
void ldbm_mimo_bin(const ldbm_mimo_snapshot *snap, int sign, int64_t *s_re, int64_t *s_im);
int ldbm_mimo_singular_bin(const ldbm_mimo_snapshot *snap, int sign, int thresh);
int ldbm_mimo_singular(const ldbm_mimo_snapshot *snap);
int ldbm_mimo_off_centre(const ldbm_mimo_snapshot *snap);

/* timing detector and loop */
#define LDBM_MAX_BAND (LDBM_MAX_LANES / 4)

typedef struct {
    int lanes;
    ldbm_cplx correction[LDBM_MAX_BAND];
    uint32_t phase;
    int32_t integrator;
    int32_t error;
} ldbm_timing;

void ldbm_timing_init(ldbm_timing *tm, int lanes);
int ldbm_timing_link_disp(int bulk, const int *sec_disp, const int *bypass);
void ldbm_timing_load(ldbm_timing *tm, int link_disp);
int32_t ldbm_timing_detect(ldbm_timing *tm, const ldbm_cplx *bins_x, const ldbm_cplx *bins_y);
void ldbm_timing_update(ldbm_timing *tm, int32_t error, int kp_shift, int ki_shift);
void ldbm_timing_write(ldbm_timing *tm, int phase);

/* back-propagation sections */
typedef struct {
    int bypass;
    int taylor2;
    int smooth_en;
    int taps;
    uint32_t gamma;
    uint32_t smooth;
    int32_t coef_re[LDBM_SEC_TAPS];
    int32_t coef_im[LDBM_SEC_TAPS];
} ldbm_sec_cfg;

typedef struct {
    ldbm_sec_cfg sec[LDBM_SECTIONS];
} ldbm_dbp_cfg;

typedef struct {
    int lanes;
    ldbm_lookahead hold;
    uint32_t gamma;
    int taylor2;
    int32_t c0, c1, c2;
} ldbm_nl;

typedef struct {
    int lanes;
    ldbm_lookahead hold;
    int32_t h_re[LDBM_SEC_TAPS];
    int32_t h_im[LDBM_SEC_TAPS];
} ldbm_fir;

typedef struct {
    int lanes;
    ldbm_nl nl[LDBM_SECTIONS];
    ldbm_fir fir[LDBM_SECTIONS];
    /* words that left each section in the last step, sections 0 .. sections_out-1 */
    int sections_out;
    ldbm_word section_out[LDBM_SECTIONS];
} ldbm_dbp;

void ldbm_sec_cfg_reset(ldbm_sec_cfg *cfg);
void ldbm_dbp_cfg_reset(ldbm_dbp_cfg *cfg);
int ldbm_sec_taps(int taps);

void ldbm_nl_init(ldbm_nl *nl, int lanes);
void ldbm_nl_load(ldbm_nl *nl, const ldbm_sec_cfg *cfg);
int ldbm_nl_step(ldbm_nl *nl, const ldbm_sec_cfg *cfg, const ldbm_word *in, ldbm_word *out);
void ldbm_nl_commit_now(ldbm_nl *nl, const ldbm_sec_cfg *cfg);

void ldbm_fir_init(ldbm_fir *fir, int lanes);
void ldbm_fir_load(ldbm_fir *fir, const ldbm_sec_cfg *cfg);
int ldbm_fir_step(ldbm_fir *fir, const ldbm_sec_cfg *cfg, const ldbm_word *in, ldbm_word *out);
void ldbm_fir_commit_now(ldbm_fir *fir, const ldbm_sec_cfg *cfg);

void ldbm_dbp_init(ldbm_dbp *dbp, int lanes);
int ldbm_dbp_step(ldbm_dbp *dbp, const ldbm_dbp_cfg *cfg, const ldbm_word *in, ldbm_word *out);
void ldbm_dbp_commit_now(ldbm_dbp *dbp, const ldbm_dbp_cfg *cfg);


/* blind cd scan */
#define LDBM_SCAN_SLOTS 8
#define LDBM_SCAN_LOG2_MAX 15

enum {
    LDBM_SCAN_IDLE,
    LDBM_SCAN_WAIT_COARSE,
    LDBM_SCAN_COARSE,
    LDBM_SCAN_WAIT_FINE,
    LDBM_SCAN_FINE
};

typedef struct {
    int lanes;
    int phase;
    int log2_blocks;
    int coarse;
    int fine;
    int wait;
    int blocks;
    int first;
    int step;
    int count;
    int pass;
    uint64_t accumulator[LDBM_SCAN_SLOTS];
    uint32_t pass_cost[LDBM_SCAN_SLOTS];
    int best_valid;
    uint32_t best_cost;
    int best_index;
    int best_disp;
    int coarse_winner;
    int estimate;
    uint32_t cost;
} ldbm_scan;

int ldbm_scan_range(int lanes);
int ldbm_scan_blocks_log2(int lanes, int log2_blocks);
void ldbm_scan_init(ldbm_scan *scan, int lanes);
void ldbm_scan_start(ldbm_scan *scan, int log2_blocks, int coarse, int fine);
void ldbm_scan_abort(ldbm_scan *scan);
int ldbm_scan_busy(const ldbm_scan *scan);
void ldbm_scan_tone_pair(int lanes, ldbm_cplx u_x, ldbm_cplx v_x, ldbm_cplx u_y, ldbm_cplx v_y, ldbm_cplx *tone);
void ldbm_scan_tone(int lanes, const ldbm_cplx *bins_x, const ldbm_cplx *bins_y, ldbm_cplx *tone);
int ldbm_scan_ramp_index(int lanes, int disp, int slot);
int ldbm_scan_block(ldbm_scan *scan, const ldbm_cplx *tone);
int ldbm_scan_refine(int winner, int fine, uint32_t below, uint32_t centre, uint32_t above);
int ldbm_scan_length(int lanes, int log2_blocks, int coarse);

/* acquisition sequencer, one call per clock */
enum {
    LDBM_SEQ_IDLE,
    LDBM_SEQ_SIGNAL_DETECT,
    LDBM_SEQ_CD_SCAN,
    LDBM_SEQ_TIMING_LOCK,
    LDBM_SEQ_CMA,
    LDBM_SEQ_FREQ_ACQ,
    LDBM_SEQ_RADIUS,
    LDBM_SEQ_DD,
    LDBM_SEQ_LOCKED
};

enum {
    LDBM_SEQ_TO_SIGNAL,
    LDBM_SEQ_TO_SCAN,
    LDBM_SEQ_TO_TIMING,
    LDBM_SEQ_TO_CMA,
    LDBM_SEQ_TO_FREQ,
    LDBM_SEQ_TO_RADIUS,
    LDBM_SEQ_TO_DD,
    LDBM_SEQ_TIMEOUTS
};

typedef struct {
    int timeout[LDBM_SEQ_TIMEOUTS];
    int slip_max;
    int tr_err_max;
    int clip_freeze;
    int los_thresh;
    int foe_log2_avg;
} ldbm_seq_cfg;

typedef struct {
    int auto_mode;
    int adc_valid;
    int los;
    int stall;
    int power[LDBM_ADC_LANES];
    int clip[LDBM_ADC_LANES];
    int bin_valid;
    int bin_half;
    int tr_err;
    int slip_x;
    int slip_y;
    int cma_restart;
    int snr_low;
    int format_active;
    int format_done;
    int scan_done;
    int scan_est;
    int bank_done;
    int host_scan_start;
} ldbm_seq_in;

typedef struct {
    int state;
    int locked;
    int llr_en;
    int tr_en;
    int foe_en;
    int foe_track;
    int cpr_en;
    int mimo_mode;
    int mimo_init;
    int scan_start;
    int scan_abort;
    int bank_req;
    int scan_est;
    int inc_reacq;
    int ev_lock_lost;
    int ev_locked;
    int scan_host_done;
} ldbm_seq_out;

#define LDBM_SEQ_CLIP_DELAY 16

typedef struct {
    int lanes;
    int state;
    long words;
    int signal_count;
    int timing_count;
    long timing_sum;
    long dwell;
    int scan_finished;
    int bank_wait;
    int scan_est;
    int host_scan;
    int clip_run;
    int tr_err_run;
    long slip_window;
    long slips;
    int valid_line[LDBM_SEQ_CLIP_DELAY];
    ldbm_seq_in in_q;
    ldbm_seq_cfg cfg_q;
    ldbm_seq_out out;
} ldbm_seq;

void ldbm_seq_cfg_reset(ldbm_seq_cfg *cfg);
void ldbm_seq_init(ldbm_seq *seq, int lanes);
void ldbm_seq_decide(ldbm_seq *seq, const ldbm_seq_cfg *cfg, const ldbm_seq_in *in);
void ldbm_seq_clock(ldbm_seq *seq, const ldbm_seq_cfg *cfg, const ldbm_seq_in *in);
void ldbm_seq_follow(const ldbm_seq *seq, ldbm_seq_out *out);

/* performance monitor, one call per valid CPR output word */
typedef struct {
    int lanes;
    int format;
    long symbols;
    uint64_t sum_sig[2];
    uint64_t sum_err[2];
    long windows;
    uint32_t sig[2];
    uint32_t err[2];
} ldbm_pmon;

int32_t ldbm_pmon_decide(int32_t value, int format);
int ldbm_pmon_window_log2(int lanes, int log2_symbols);
uint32_t ldbm_pmon_scale(uint64_t sum, int window_log2);
int ldbm_pmon_snr_low(const uint32_t sig[2], const uint32_t err[2], int ratio);
void ldbm_pmon_init(ldbm_pmon *pmon, int lanes);
void ldbm_pmon_restart(ldbm_pmon *pmon);
void ldbm_pmon_commit_now(ldbm_pmon *pmon, int format);
int ldbm_pmon_word(ldbm_pmon *pmon, int log2_symbols, const ldbm_cplx *x, const ldbm_cplx *y, int token,
                   int format);

/* capture buffer, one call per clock */
#define LDBM_CAP_WORDS 64
#define LDBM_CAP_SETTLE 18

enum {
    LDBM_CAP_ING = 0,
    LDBM_CAP_CDB = 1,
    LDBM_CAP_SEC0 = 2,
    LDBM_CAP_MIMO = 8,
    LDBM_CAP_FOE = 9,
    LDBM_CAP_CPR = 10,
    LDBM_CAP_LLR = 11,
    LDBM_CAP_ADC = 12,
    LDBM_CAP_TAPS = 16
};

enum { LDBM_CAP_IDLE, LDBM_CAP_ARMED, LDBM_CAP_WAIT, LDBM_CAP_FINISH };

typedef struct {
    long clock;
    int write;
    int start;
    int tap;
    int pol;
    int trig;
    int los;
    int lock_lost;
    int cma_restart;
    int slip;
    int valid;
} ldbm_capture_in;

typedef struct {
    int lanes;
    int state;
    int busy;
    int done;
    int ev_done;
    int refused;
    int tap;
    int pol;
    int trig;
    int ctrl_tap;
    int ctrl_pol;
    int ctrl_trig;
    int words;
    int los_last;
    int settle_pending;
    long settle_clock;
    long arm_clock;
    long first_clock;
    long last_clock;
    uint32_t row[LDBM_CAP_WORDS][LDBM_MAX_LANES];
} ldbm_capture;

int ldbm_capture_levels(int lanes);
int ldbm_capture_delay(int tap);
uint32_t ldbm_capture_entry(int tap, int lanes, int pol, const ldbm_cplx *x, const ldbm_cplx *y, const int8_t *llr,
                            int format, int lane);
void ldbm_capture_init(ldbm_capture *cap, int lanes);
void ldbm_capture_reset(ldbm_capture *cap);
int ldbm_capture_clock(ldbm_capture *cap, const ldbm_capture_in *in);
uint32_t ldbm_capture_read(const ldbm_capture *cap, int word, int lane, int *error);

/* whole chain */
typedef struct {
    ldbm_ing_shadow ing;
    int cd_disp;
    ldbm_cd_shadow cd;
    ldbm_dbp_cfg dbp;
    int sec_disp[LDBM_SECTIONS];
    int mimo_taps;
    int cpr_m1;
    int format;
    int llr_scale;
} ldbm_shadow;

typedef struct {
    ldbm_ing_cfg ing;
    ldbm_mimo_cfg mimo;
    ldbm_foe_cfg foe;
    int cpr_en;
    int cpr_slip;
    int llr_en;
} ldbm_direct;

typedef struct {
    int count;
    ldbm_word word[2];
} ldbm_boundary;

/* units whose sequencer-owned settings a chain hook may change before each of their words */
enum { LDBM_AT_CD, LDBM_AT_MIMO, LDBM_AT_FOE, LDBM_AT_CPR, LDBM_AT_PACK, LDBM_AT_UNITS };

typedef struct {
    int lanes;
    ldbm_ingress ing;
    ldbm_cd cd;
    ldbm_dbp dbp;
    ldbm_mimo mimo;
    ldbm_foe foe;
    ldbm_cpr cpr;
    ldbm_demap demap;
    ldbm_pack pack;
    ldbm_shadow shadow;
    ldbm_direct direct;
    int cd_active_disp;
    int cd_secsum;
    int bulk_sat;
    int auto_mode;
    int scan_est;
    int commit_pending;
    long words;
    int token_left;
    int partial_dropped;
    ldbm_ing_status ing_status;
    ldbm_boundary ing_out;
    ldbm_boundary cd_out;
    ldbm_boundary dbp_out;
    ldbm_boundary mimo_out;
    ldbm_boundary foe_out;
    ldbm_boundary cpr_out;
    ldbm_boundary sec_out[LDBM_SECTIONS];
    int8_t llr_word[2][LDBM_MAX_LLRS];
    int llr_format[2];
    int beats;
    int8_t beat[2][LDBM_MAX_LLRS];
    int beat_user[2];
    /* automatic mode: called before a unit takes a word, and the packer enable is then taken per word */
    void (*hook)(void *context, int unit);
    void *hook_context;
} ldbm_chain;

void ldbm_shadow_reset(ldbm_shadow *shadow, int lanes);
void ldbm_direct_reset(ldbm_direct *direct);
void ldbm_chain_init(ldbm_chain *chain, int lanes);
void ldbm_chain_commit(ldbm_chain *chain);
void ldbm_chain_commit_now(ldbm_chain *chain);
int ldbm_chain_section_sum(const ldbm_chain *chain);
int ldbm_chain_bulk_max(const ldbm_chain *chain);
int ldbm_chain_bulk_target(const ldbm_chain *chain, int *saturated);
int ldbm_chain_bank_update(ldbm_chain *chain);
int ldbm_chain_step(ldbm_chain *chain, const int32_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES]);

#ifdef __cplusplus
}
#endif

#endif
