#include <complex.h>
#include <math.h>
#include <stdlib.h>
#include <string.h>

#define MAX_LANES 256
#define MAX_SYMS (MAX_LANES / 2)
#define MAX_GROUPS (MAX_SYMS / 8)
#define MAX_UPD 16
#define TAPS 15
#define CENTRE 7
#define BEFORE 7
#define AFTER 6
#define D_UPD 103
#define ROW_STAGE 96
#define G1_STAGE 97
#define DEPTH 128
#define SNAPSHOTS 32
#define CHECK_DELAY 14
#define BIN_DELAY 16
#define FOE_DELAY 35
#define FOE_QUEUE 64
#define D_FT 60
#define TRACK_GAIN_MAX 96
#define PHASES 32
#define GROUP 8
#define TURN24 16777216.0
#define TURN16 65536.0

typedef double complex cplx;

static const double ring_qpsk[] = {524288};
static const double ring_16qam[] = {131072, 655360, 1179648};
static const double thr_16qam[] = {343151, 898381};
static const double thr_64qam[] = {85788, 224596, 357445, 489326, 681829, 883521, 1077358, 1402132};
static const double target_64qam[] = {216269, 321126, 425984, 530842, 635699, 845414, 950272, 1159987, 1474560};
static const double cut_64qam = 1736704;

typedef struct {
    int mode;
    int mu_shift;
    int taps;
    double r2;
    int foe_en;
    int log2_avg;
    int gain_shift;
    int acq;
    int cpr_en;
    int m1;
    int slip_thresh;
    int sing_thresh;
    int centre_thresh;
    int centre_en;
    int track;
    int freeze;
    int track_gain;
} dc_cfg;

typedef struct {
    cplx window[2][2 * MAX_UPD + 13];
    cplx z[2][MAX_UPD];
    cplx dd[2][MAX_UPD];
    int radius_kind;
    double r2;
    int mode;
    int mu_shift;
} dc_row;

typedef struct {
    long due;
    double estimate;
    double correction[FOE_QUEUE];
    int hold;
    int written;
    double difference;
    int gain_shift;
} dc_foe_update;

typedef struct {
    int valid;
    cplx sym[2][MAX_SYMS];
    cplx rot[MAX_UPD];
    int theta[2][MAX_GROUPS];
    double group_sum[2][MAX_GROUPS][PHASES];
    cplx refine_sum[2][MAX_GROUPS];
} dc_cpr_word;

typedef struct {
    int lanes;
    int syms;
    int upd;
    int groups;
    int format;
    dc_cfg cfg;

    /* equalizer */
    cplx h[4][TAPS];
    int taps;
    long inputs;
    long outputs;
    long first_update;
    int have_prev;
    cplx prev[2][MAX_LANES];
    cplx cur[2][MAX_LANES];
    dc_row rows[DEPTH];
    long dd_words;
    cplx snapshot[SNAPSHOTS][4][TAPS];
    long restarts;
    long drops;
    long repeats;

    /* frequency */
    long foe_words;
    double phase;
    double freq;
    double freq_used[FOE_QUEUE];
    cplx last[2];
    int block_count;
    cplx block_sum;
    dc_foe_update queue[FOE_QUEUE];
    long queued;
    double estimate;
    double correction[FOE_QUEUE];
    int hold;
    int written;

    /* phase */
    int cpr_count;
    long cpr_words;
    dc_cpr_word cpr_prev;
    dc_cpr_word cpr_held;
    dc_cpr_word cpr_cur;
    int theta[2];
    int last_index[2];
    int first_step_done;
    long slips[2];
    cplx test[PHASES];
} dc_chain;

static int tap_count(int taps)
{
    int odd = taps | 1;

    if (odd < 7)
        return 7;
    return odd > TAPS ? TAPS : odd;
}

void *dc_new(int lanes)
{
    dc_chain *chain;
    int b;

    if (lanes < 16 || lanes > MAX_LANES || (lanes & (lanes - 1)))
        return NULL;
    chain = (dc_chain *)calloc(1, sizeof(dc_chain));
    if (!chain)
        return NULL;
    chain->lanes = lanes;
    chain->syms = lanes / 2;
    chain->upd = lanes / 4 < MAX_UPD ? lanes / 4 : MAX_UPD;
    chain->groups = chain->syms / GROUP;
    chain->taps = TAPS;
    chain->h[0][CENTRE] = 8192;
    chain->h[3][CENTRE] = 8192;
    chain->theta[0] = chain->theta[1] = 0;
    chain->last_index[0] = chain->last_index[1] = 16;
    for (b = 0; b < PHASES; b++)
        chain->test[b] = cexp(-2.0 * M_PI * I * (b - 16) / 128.0);
    chain->cfg.taps = TAPS;
    chain->cfg.mu_shift = 10;
    chain->cfg.r2 = 524288;
    chain->cfg.log2_avg = 4;
    chain->cfg.gain_shift = 4;
    chain->cfg.acq = 1;
    chain->cfg.m1 = 7;
    chain->cfg.slip_thresh = 0x1c00;
    chain->cfg.sing_thresh = 4096;
    chain->cfg.centre_thresh = 16;
    chain->cfg.centre_en = 1;
    chain->cfg.track_gain = 32;
    return chain;
}

void dc_free(void *handle)
{
    free(handle);
}

int dc_set(void *handle, const char *name, double value)
{
    dc_chain *chain = (dc_chain *)handle;
    dc_cfg *cfg = &chain->cfg;
    int v = (int)value;

    if (!strcmp(name, "MIMO_MODE"))
        cfg->mode = v;
    else if (!strcmp(name, "MU_SHIFT"))
        cfg->mu_shift = v;
    else if (!strcmp(name, "MIMO_TAPS")) {
        cfg->taps = v;
        chain->taps = tap_count(v);
    } else if (!strcmp(name, "CMA_R2"))
        cfg->r2 = value;
    else if (!strcmp(name, "FOE_EN"))
        cfg->foe_en = v;
    else if (!strcmp(name, "LOG2_AVG"))
        cfg->log2_avg = v;
    else if (!strcmp(name, "GAIN_SHIFT"))
        cfg->gain_shift = v;
    else if (!strcmp(name, "ACQ"))
        cfg->acq = v;
    else if (!strcmp(name, "CPR_EN"))
        cfg->cpr_en = v;
    else if (!strcmp(name, "CPR_WIN"))
        cfg->m1 = v;
    else if (!strcmp(name, "CPR_SLIP"))
        cfg->slip_thresh = v;
    else if (!strcmp(name, "SING_THRESH"))
        cfg->sing_thresh = v;
    else if (!strcmp(name, "CENTRE_THRESH"))
        cfg->centre_thresh = v;
    else if (!strcmp(name, "CENTRE_EN"))
        cfg->centre_en = v;
    else if (!strcmp(name, "TRACK"))
        cfg->track = v;
    else if (!strcmp(name, "FREEZE"))
        cfg->freeze = v;
    else if (!strcmp(name, "TRACK_GAIN"))
        cfg->track_gain = v > TRACK_GAIN_MAX ? TRACK_GAIN_MAX : v;
    else if (!strcmp(name, "FORMAT"))
        chain->format = v;
    else if (!strcmp(name, "FOE_FREQ")) {
        chain->freq = value;
        chain->written = 1;
    }
    else
        return -1;
    return 0;
}

/* host image in tap units, 8192 = 1.0 */
void dc_taps(void *handle, const double *re, const double *im)
{
    dc_chain *chain = (dc_chain *)handle;
    int f;
    int j;

    for (f = 0; f < 4; f++)
        for (j = 0; j < TAPS; j++)
            chain->h[f][j] = re[f * TAPS + j] + I * im[f * TAPS + j];
}

long dc_slips(void *handle, int pol)
{
    return ((dc_chain *)handle)->slips[pol];
}

/* NCO frequency in 2^-24 turn per symbol */
double dc_freq(void *handle)
{
    return ((dc_chain *)handle)->freq;
}

/* restarts, drops and repeats */
long dc_events(void *handle, int which)
{
    dc_chain *chain = (dc_chain *)handle;

    return which == 0 ? chain->restarts : which == 1 ? chain->drops : chain->repeats;
}

/* slicer of the phase search, g the grid step and K levels each side */
static double decide_axis(double u, int format)
{
    int log2g = 9 - format;
    double g = (double)(1 << log2g);
    int levels = 1 << format;
    double k = floor(u / (2.0 * g));

    if (k < -levels)
        k = -levels;
    if (k > levels - 1)
        k = levels - 1;
    return (2.0 * k + 1.0) * g;
}

static cplx decide(cplx u, int format)
{
    return decide_axis(creal(u), format) + I * decide_axis(cimag(u), format);
}

static double radius_target(double power, int format, int radius_kind, double r2)
{
    const double *thr = format == 1 ? thr_16qam : thr_64qam;
    int count = format == 1 ? 2 : format == 2 ? 8 : 0;
    int index = 0;
    int t;

    if (!radius_kind)
        return r2;
    for (t = 0; t < count; t++)
        if (power >= thr[t])
            index++;
    if (format == 2)
        return target_64qam[index];
    return format == 1 ? ring_16qam[index] : ring_qpsk[0];
}

static cplx row_error(const dc_row *row, int format, int pol, int k)
{
    cplx z = row->z[pol][k];
    double power = creal(z) * creal(z) + cimag(z) * cimag(z);
    double distance = (radius_target(power, format, row->radius_kind, row->r2) - power) / 256.0;

    if (row->radius_kind && format == 2 && power >= cut_64qam)
        distance = 0.0;
    return z * distance / 1024.0;
}

static void apply_update(dc_chain *chain, long word)
{
    dc_row *row = &chain->rows[word % DEPTH];
    cplx error[2][MAX_UPD];
    int half = (chain->taps - 1) / 2;
    double step = ldexp(1.0, -(row->mu_shift + 8));
    int f;
    int pol;
    int k;
    int j;

    if (row->mode == 0 || (row->mode == 1 && row->radius_kind) || (row->mode == 2 && !row->radius_kind))
        return;
    for (pol = 0; pol < 2; pol++)
        for (k = 0; k < chain->upd; k++)
            error[pol][k] = row->mode == 3 ? row->dd[pol][k] : row_error(row, chain->format, pol, k);

    for (f = 0; f < 4; f++) {
        int out = f / 2;
        int in = f % 2;

        for (j = 0; j < TAPS; j++) {
            cplx g = 0;

            if (abs(j - CENTRE) > half) {
                chain->h[f][j] = 0;
                continue;
            }
            for (k = 0; k < chain->upd; k++)
                g += error[out][k] * conj(row->window[in][BEFORE + 2 * k + CENTRE - j]);
            chain->h[f][j] += g * step;
        }
    }
}

/* response of the filters at bin 0 (sign 0) and at +-1/8 of the sample rate */
static void response(const cplx taps[4][TAPS], int sign, cplx *s)
{
    int f;
    int j;

    for (f = 0; f < 4; f++) {
        s[f] = 0;
        for (j = 0; j < TAPS; j++)
            s[f] += taps[f][j] * cexp(-I * M_PI * sign * (j - CENTRE) / 4.0);
    }
}

/* |det|^2 below THRESH / 2^16 of the product of the row energies */
static int singular_bin(const cplx *s, int thresh)
{
    cplx det = s[0] * s[3] - s[1] * s[2];
    double p_x = creal(s[0] * conj(s[0]) + s[1] * conj(s[1]));
    double p_y = creal(s[2] * conj(s[2]) + s[3] * conj(s[3]));

    return creal(det * conj(det)) < ldexp(thresh, -16) * p_x * p_y;
}

static int off_centre(const cplx taps[4][TAPS], int thresh)
{
    double total = 0.0;
    double moment = 0.0;
    int j;

    for (j = 0; j < TAPS; j++) {
        double energy = creal(taps[0][j] * conj(taps[0][j]) + taps[3][j] * conj(taps[3][j]));

        total += energy;
        moment += (j - CENTRE) * energy;
    }
    if (8.0 * moment > thresh * total)
        return 1;
    if (-8.0 * moment > thresh * total)
        return -1;
    return 0;
}

static void shift_taps(dc_chain *chain, int step)
{
    int f;
    int j;

    for (f = 0; f < 4; f++) {
        cplx moved[TAPS];

        for (j = 0; j < TAPS; j++)
            moved[j] = j + step >= 0 && j + step < TAPS ? chain->h[f][j + step] : 0;
        memcpy(chain->h[f], moved, sizeof(moved));
    }
}

/* bin 0 and centering on the snapshot of 14 words ago, bins + and - on the one of 16 */
static int tap_check(dc_chain *chain, int mode)
{
    const dc_cfg *cfg = &chain->cfg;
    cplx (*snap)[TAPS] = chain->snapshot[(chain->inputs - CHECK_DELAY) % SNAPSHOTS];
    cplx (*early)[TAPS] = chain->snapshot[(chain->inputs - BIN_DELAY) % SNAPSHOTS];
    cplx s[4];
    int singular = 0;
    int side;
    int j;

    if (mode == 1 && cfg->sing_thresh) {
        response((const cplx (*)[TAPS])snap, 0, s);
        singular = singular_bin(s, cfg->sing_thresh);
        response((const cplx (*)[TAPS])early, 1, s);
        singular |= singular_bin(s, cfg->sing_thresh);
        response((const cplx (*)[TAPS])early, -1, s);
        singular |= singular_bin(s, cfg->sing_thresh);
    }
    if (singular) {
        for (j = 0; j < TAPS; j++) {
            chain->h[2][j] = -conj(chain->h[1][TAPS - 1 - j]);
            chain->h[3][j] = conj(chain->h[0][TAPS - 1 - j]);
        }
        chain->restarts++;
        return 1;
    }
    if ((mode == 1 || mode == 2) && cfg->centre_en) {
        side = off_centre((const cplx (*)[TAPS])snap, cfg->centre_thresh);
        if (side) {
            shift_taps(chain, 2 * side);
            if (side > 0)
                chain->drops++;
            else
                chain->repeats++;
            return 1;
        }
    }
    return 0;
}

/* one equalizer input word; returns 1 when it releases an output word */
static int mimo_step(dc_chain *chain, const cplx *in_x, const cplx *in_y, cplx *x_out, cplx *y_out)
{
    cplx window[2][MAX_LANES + BEFORE + AFTER];
    int lanes = chain->lanes;
    long word = chain->outputs;
    dc_row *row;
    int half;
    int pol;
    int lane;
    int k;
    int j;

    memcpy(chain->snapshot[chain->inputs % SNAPSHOTS], chain->h, sizeof(chain->h));
    if (chain->inputs >= ROW_STAGE)
        chain->rows[(chain->inputs - ROW_STAGE) % DEPTH].mode = chain->cfg.mode;
    if (chain->inputs >= G1_STAGE)
        chain->rows[(chain->inputs - G1_STAGE) % DEPTH].mu_shift = chain->cfg.mu_shift;

    if (!chain->have_prev) {
        memset(chain->prev, 0, sizeof(chain->prev));
        memcpy(chain->cur[0], in_x, sizeof(cplx) * lanes);
        memcpy(chain->cur[1], in_y, sizeof(cplx) * lanes);
        chain->have_prev = 1;
        chain->inputs++;
        return 0;
    }

    /* a check that acts replaces the update and discards those in flight */
    if (word - D_UPD >= chain->first_update) {
        if (tap_check(chain, chain->rows[(word - D_UPD) % DEPTH].mode))
            chain->first_update = word + 1;
        else
            apply_update(chain, word - D_UPD);
    }
    half = (chain->taps - 1) / 2;

    for (lane = 0; lane < BEFORE; lane++) {
        window[0][lane] = chain->prev[0][lanes - BEFORE + lane];
        window[1][lane] = chain->prev[1][lanes - BEFORE + lane];
    }
    for (lane = 0; lane < lanes; lane++) {
        window[0][BEFORE + lane] = chain->cur[0][lane];
        window[1][BEFORE + lane] = chain->cur[1][lane];
    }
    for (lane = 0; lane < AFTER; lane++) {
        window[0][BEFORE + lanes + lane] = in_x[lane];
        window[1][BEFORE + lanes + lane] = in_y[lane];
    }

    for (pol = 0; pol < 2; pol++) {
        cplx *out = pol ? y_out : x_out;

        for (k = 0; k < chain->syms; k++) {
            cplx acc = 0;
            int in;

            for (in = 0; in < 2; in++)
                for (j = CENTRE - half; j <= CENTRE + half; j++)
                    acc += window[in][BEFORE + 2 * k + CENTRE - j] * chain->h[2 * pol + in][j];
            out[k] = acc / 2048.0;
        }
    }

    row = &chain->rows[word % DEPTH];
    for (pol = 0; pol < 2; pol++) {
        for (lane = 0; lane < 2 * chain->upd + 13; lane++)
            row->window[pol][lane] = window[pol][lane];
        for (k = 0; k < chain->upd; k++)
            row->z[pol][k] = pol ? y_out[k] : x_out[k];
    }
    row->radius_kind = chain->cfg.mode == 2;
    row->r2 = chain->cfg.r2;

    memcpy(chain->prev, chain->cur, sizeof(chain->cur));
    memcpy(chain->cur[0], in_x, sizeof(cplx) * lanes);
    memcpy(chain->cur[1], in_y, sizeof(cplx) * lanes);
    chain->outputs++;
    chain->inputs++;
    return 1;
}

static void dd_error(dc_chain *chain, const cplx *err_x, const cplx *err_y)
{
    dc_row *row = &chain->rows[chain->dd_words % DEPTH];
    int k;

    for (k = 0; k < chain->upd; k++) {
        row->dd[0][k] = err_x[k];
        row->dd[1][k] = err_y[k];
    }
    chain->dd_words++;
}

static cplx fourth_power(cplx z, cplx q)
{
    cplx v = z * conj(q) / 256.0;
    cplx w = v * v / 65536.0;

    return w * w / 16.0;
}

static double wrap24(double value)
{
    return value - TURN24 * floor(value / TURN24 + 0.5);
}

/* derotator and fourth-power estimator; rot carries exp(+j*phase) of the update symbols */
static void foe_step(dc_chain *chain, const cplx *x, const cplx *y, cplx *x_out, cplx *y_out, cplx *rot)
{
    dc_cfg *cfg = &chain->cfg;
    long word = chain->foe_words;
    cplx word_sum = 0;
    int syms = chain->syms;
    int written = chain->written;
    int changed = 0;
    int k;
    long i;

    chain->written = 0;

    chain->freq_used[word % FOE_QUEUE] = chain->freq;

    for (k = 0; k < syms; k++) {
        cplx c = cfg->foe_en ? cexp(2.0 * M_PI * I * (chain->phase + k * chain->freq) / TURN24) : 1.0;

        x_out[k] = x[k] * conj(c);
        y_out[k] = y[k] * conj(c);
        if (k < chain->upd)
            rot[k] = c;
    }
    chain->phase = cfg->foe_en ? wrap24(chain->phase + syms * chain->freq) : 0.0;

    for (k = 0; k < syms; k++) {
        word_sum += fourth_power(x[k], k ? x[k - 1] : chain->last[0]);
        word_sum += fourth_power(y[k], k ? y[k - 1] : chain->last[1]);
    }
    chain->last[0] = x[syms - 1];
    chain->last[1] = y[syms - 1];

    if (chain->block_count == 0)
        chain->block_sum = 0;
    chain->block_sum += word_sum;
    if (chain->block_count >= (1 << cfg->log2_avg) - 1) {
        dc_foe_update *update = &chain->queue[chain->queued++ % FOE_QUEUE];

        update->due = word + FOE_DELAY - 2;
        update->estimate = carg(chain->block_sum) / (2.0 * M_PI) * 4194304.0;
        chain->block_count = 0;
    } else
        chain->block_count++;

    for (i = 0; i < FOE_QUEUE && i < chain->queued; i++) {
        dc_foe_update *update = &chain->queue[i];

        if (update->due == word) {
            chain->estimate = update->estimate;
            update->difference = update->estimate - chain->freq_used[word % FOE_QUEUE];
            update->gain_shift = cfg->gain_shift;
        }
    }
    for (i = 0; i < FOE_QUEUE && i < chain->queued; i++) {
        dc_foe_update *update = &chain->queue[i];

        if (update->due + 1 != word)
            continue;
        update->due = -10;
        if (written || !cfg->foe_en || cfg->track || cfg->freeze)
            continue;
        if (cfg->acq)
            chain->freq = update->estimate;
        else
            chain->freq = wrap24(chain->freq + ldexp(update->difference, -update->gain_shift));
        changed = 1;
    }

    /* decision-aided correction of word n is taken with word n + D_FT - 1 */
    if (word >= D_FT - 1 && cfg->foe_en && cfg->track && !cfg->freeze && !written && chain->hold == 0)
        chain->freq = wrap24(chain->freq + chain->correction[(word - D_FT + 1) % FOE_QUEUE] / 16.0);
    if (written || !cfg->foe_en || changed)
        chain->hold = D_FT;
    else if (chain->hold)
        chain->hold--;
    chain->foe_words++;
}

static void group_sums(dc_chain *chain, dc_cpr_word *w)
{
    int log2g = 9 - chain->format;
    double scale = ldexp(1.0, -(log2g - 5));
    int pol;
    int g;
    int b;
    int s;

    for (pol = 0; pol < 2; pol++)
        for (g = 0; g < chain->groups; g++)
            for (b = 0; b < PHASES; b++) {
                double sum = 0.0;

                for (s = 0; s < GROUP; s++) {
                    cplx u = w->sym[pol][GROUP * g + s] * chain->test[b];
                    cplx e = (u - decide(u, chain->format)) * scale;

                    sum += creal(e) * creal(e) + cimag(e) * cimag(e);
                }
                w->group_sum[pol][g][b] = sum;
            }
}

/* first pass of the word waiting for look-ahead, once the word after it has its group sums */
static void first_pass(dc_chain *chain, const dc_cpr_word *next)
{
    dc_cpr_word *word = &chain->cpr_cur;
    const dc_cpr_word *before = &chain->cpr_held;
    int groups = chain->groups;
    int m = chain->cfg.m1 + 1;
    int increment = 0;
    int first;
    int pol;
    int k;

    if (m > chain->lanes / 8)
        m = chain->lanes / 8;
    first = -(m - 1) / 2;

    for (pol = 0; pol < 2; pol++) {
        int index[MAX_GROUPS] = {0};
        int prefix = 0;

        /* phase search over the window */
        for (k = 0; k < groups; k++) {
            double best = 0.0;
            int b;

            index[k] = 0;
            for (b = 0; b < PHASES; b++) {
                double sum = 0.0;
                int j;

                for (j = k + first; j < k + first + m; j++) {
                    if (j < 0)
                        sum += before->valid ? before->group_sum[pol][j + groups][b] : 0.0;
                    else if (j >= groups)
                        sum += next->group_sum[pol][j - groups][b];
                    else
                        sum += word->group_sum[pol][j][b];
                }
                if (b == 0 || sum < best) {
                    best = sum;
                    index[k] = b;
                }
            }
        }

        /* unwrap and slips */
        for (k = 0; k < groups; k++) {
            int previous = k ? index[k - 1] : chain->last_index[pol];
            int delta = ((index[k] - previous + 16) & 31) - 16;
            int magnitude = delta < 0 ? -delta : delta;

            if (k || chain->first_step_done) {
                if (512 * magnitude >= chain->cfg.slip_thresh)
                    chain->slips[pol]++;
                else
                    increment += delta;
            }
            prefix += delta;
            word->theta[pol][k] = (chain->theta[pol] + 512 * prefix) & 0xffff;
        }
        chain->theta[pol] = word->theta[pol][groups - 1];
        chain->last_index[pol] = index[groups - 1];

        /* refinement products at the first-pass phase of each group */
        for (k = 0; k < groups; k++) {
            cplx sum = 0;
            int s;

            for (s = 0; s < GROUP; s++) {
                cplx z = word->sym[pol][GROUP * k + s];
                cplx v = z * cexp(-2.0 * M_PI * I * word->theta[pol][k] / TURN16);
                double a_re = 2.0 * fmin(fmax(floor(creal(v) / 256.0), -4.0), 3.0) + 1.0;
                double a_im = 2.0 * fmin(fmax(floor(cimag(v) / 256.0), -4.0), 3.0) + 1.0;

                sum += z * (a_re - I * a_im);
            }
            word->refine_sum[pol][k] = sum;
        }
    }
    chain->correction[chain->cpr_words++ % FOE_QUEUE] =
        chain->cfg.track_gain * increment * ldexp(1.0, 7 - (int)round(log2(chain->syms)));
    chain->first_step_done = 1;
}

/* one phase input word; returns 1 when it releases an output word */
static int cpr_step(dc_chain *chain, const cplx *x, const cplx *y, const cplx *rot, cplx *x_out, cplx *y_out,
                    cplx *err_x, cplx *err_y)
{
    dc_cpr_word next;
    dc_cpr_word *out_word = &chain->cpr_held;
    int groups = chain->groups;
    int m = chain->cfg.m1 + 1;
    int first;
    int pol;
    int k;

    memset(&next, 0, sizeof(next));
    next.valid = 1;
    memcpy(next.sym[0], x, sizeof(cplx) * chain->syms);
    memcpy(next.sym[1], y, sizeof(cplx) * chain->syms);
    memcpy(next.rot, rot, sizeof(cplx) * chain->upd);
    group_sums(chain, &next);

    if (chain->cpr_count == 0) {
        chain->cpr_cur = next;
        chain->cpr_count = 1;
        return 0;
    }

    first_pass(chain, &next);
    if (!out_word->valid) {
        chain->cpr_held = chain->cpr_cur;
        chain->cpr_cur = next;
        return 0;
    }

    if (m > chain->lanes / 8)
        m = chain->lanes / 8;
    first = -(m - 1) / 2;

    for (pol = 0; pol < 2; pol++) {
        double phi[MAX_GROUPS];
        cplx *out = pol ? y_out : x_out;
        cplx *err = pol ? err_y : err_x;

        /* refinement of 64QAM over the window of the first pass */
        for (k = 0; k < groups; k++) {
            int theta = out_word->theta[pol][k];

            phi[k] = theta;
            if (chain->format == 2) {
                cplx sum = 0;
                double angle;
                double e;
                int j;

                for (j = k + first; j < k + first + m; j++) {
                    if (j < 0)
                        sum += chain->cpr_prev.valid ? chain->cpr_prev.refine_sum[pol][j + groups] : 0.0;
                    else if (j >= groups)
                        sum += chain->cpr_cur.refine_sum[pol][j - groups];
                    else
                        sum += out_word->refine_sum[pol][j];
                }
                angle = carg(sum) / (2.0 * M_PI) * TURN16;
                e = angle - theta;
                e -= 16384.0 * floor(e / 16384.0 + 0.5);
                phi[k] = theta + e;
            }
        }

        /* derotation and the error turned back to the equalizer output */
        for (k = 0; k < chain->syms; k++) {
            int g = k / GROUP;
            cplx turn = chain->cfg.cpr_en ? cexp(2.0 * M_PI * I * phi[g] / TURN16) : 1.0;

            out[k] = out_word->sym[pol][k] * conj(turn);
            if (k < chain->upd)
                err[k] = (decide(out[k], chain->format) - out[k]) * turn * out_word->rot[k];
        }
    }
    chain->cpr_prev = *out_word;
    chain->cpr_held = chain->cpr_cur;
    chain->cpr_cur = next;
    return 1;
}

/* words x LANES complex samples per polarization in, CPR words x SYMS per polarization out */
long dc_run(void *handle, const double *x_re, const double *x_im, const double *y_re, const double *y_im, long words,
            double *out_re, double *out_im, long out_words)
{
    dc_chain *chain = (dc_chain *)handle;
    int lanes = chain->lanes;
    int syms = chain->syms;
    cplx in_x[MAX_LANES];
    cplx in_y[MAX_LANES];
    cplx mimo_x[MAX_SYMS];
    cplx mimo_y[MAX_SYMS];
    cplx foe_x[MAX_SYMS];
    cplx foe_y[MAX_SYMS];
    cplx rot[MAX_UPD];
    cplx cpr_x[MAX_SYMS];
    cplx cpr_y[MAX_SYMS];
    cplx err_x[MAX_UPD];
    cplx err_y[MAX_UPD];
    long produced = 0;
    long w;
    int l;
    int k;

    for (w = 0; w < words; w++) {
        for (l = 0; l < lanes; l++) {
            in_x[l] = x_re[w * lanes + l] + I * x_im[w * lanes + l];
            in_y[l] = y_re[w * lanes + l] + I * y_im[w * lanes + l];
        }
        if (!mimo_step(chain, in_x, in_y, mimo_x, mimo_y))
            continue;
        foe_step(chain, mimo_x, mimo_y, foe_x, foe_y, rot);
        if (!cpr_step(chain, foe_x, foe_y, rot, cpr_x, cpr_y, err_x, err_y))
            continue;
        dd_error(chain, err_x, err_y);
        if (produced == out_words)
            return -1;
        for (k = 0; k < syms; k++) {
            out_re[(produced * 2) * syms + k] = creal(cpr_x[k]);
            out_im[(produced * 2) * syms + k] = cimag(cpr_x[k]);
            out_re[(produced * 2 + 1) * syms + k] = creal(cpr_y[k]);
            out_im[(produced * 2 + 1) * syms + k] = cimag(cpr_y[k]);
        }
        produced++;
    }
    return produced;
}

static void put_symbols(double *re, double *im, long word, int syms, const cplx *x, const cplx *y)
{
    int k;

    for (k = 0; k < syms; k++) {
        re[(word * 2) * syms + k] = creal(x[k]);
        im[(word * 2) * syms + k] = cimag(x[k]);
        re[(word * 2 + 1) * syms + k] = creal(y[k]);
        im[(word * 2 + 1) * syms + k] = cimag(y[k]);
    }
}

/*
 * dc_run with the equalizer and derotator outputs as well, each words x (X, Y) x SYMS;
 * counts[] holds the words of the equalizer, derotator and phase outputs so far
 */
long dc_capture(void *handle, const double *x_re, const double *x_im, const double *y_re, const double *y_im,
                long words, double *eq_re, double *eq_im, double *foe_re, double *foe_im, double *out_re,
                double *out_im, long out_words, long *counts)
{
    dc_chain *chain = (dc_chain *)handle;
    int lanes = chain->lanes;
    int syms = chain->syms;
    cplx in_x[MAX_LANES];
    cplx in_y[MAX_LANES];
    cplx mimo_x[MAX_SYMS];
    cplx mimo_y[MAX_SYMS];
    cplx foe_x[MAX_SYMS];
    cplx foe_y[MAX_SYMS];
    cplx rot[MAX_UPD];
    cplx cpr_x[MAX_SYMS];
    cplx cpr_y[MAX_SYMS];
    cplx err_x[MAX_UPD];
    cplx err_y[MAX_UPD];
    long w;
    int l;

    for (w = 0; w < words; w++) {
        for (l = 0; l < lanes; l++) {
            in_x[l] = x_re[w * lanes + l] + I * x_im[w * lanes + l];
            in_y[l] = y_re[w * lanes + l] + I * y_im[w * lanes + l];
        }
        if (!mimo_step(chain, in_x, in_y, mimo_x, mimo_y))
            continue;
        if (counts[0] == out_words)
            return -1;
        put_symbols(eq_re, eq_im, counts[0]++, syms, mimo_x, mimo_y);
        foe_step(chain, mimo_x, mimo_y, foe_x, foe_y, rot);
        put_symbols(foe_re, foe_im, counts[1]++, syms, foe_x, foe_y);
        if (!cpr_step(chain, foe_x, foe_y, rot, cpr_x, cpr_y, err_x, err_y))
            continue;
        dd_error(chain, err_x, err_y);
        put_symbols(out_re, out_im, counts[2]++, syms, cpr_x, cpr_y);
    }
    return counts[2];
}

/* derotator and phase search (stage 1) or the phase search alone (stage 2) on words x (X, Y) x SYMS */
long dc_tail(void *handle, int stage, const double *in_re, const double *in_im, long words, double *out_re,
             double *out_im, long out_words)
{
    dc_chain *chain = (dc_chain *)handle;
    int syms = chain->syms;
    cplx x[MAX_SYMS];
    cplx y[MAX_SYMS];
    cplx foe_x[MAX_SYMS];
    cplx foe_y[MAX_SYMS];
    cplx rot[MAX_UPD];
    cplx cpr_x[MAX_SYMS];
    cplx cpr_y[MAX_SYMS];
    cplx err_x[MAX_UPD];
    cplx err_y[MAX_UPD];
    long produced = 0;
    long w;
    int k;

    for (w = 0; w < words; w++) {
        for (k = 0; k < syms; k++) {
            x[k] = in_re[(w * 2) * syms + k] + I * in_im[(w * 2) * syms + k];
            y[k] = in_re[(w * 2 + 1) * syms + k] + I * in_im[(w * 2 + 1) * syms + k];
        }
        if (stage <= 1)
            foe_step(chain, x, y, foe_x, foe_y, rot);
        else {
            memcpy(foe_x, x, sizeof(x));
            memcpy(foe_y, y, sizeof(y));
            for (k = 0; k < MAX_UPD; k++)
                rot[k] = 1.0;
        }
        if (!cpr_step(chain, foe_x, foe_y, rot, cpr_x, cpr_y, err_x, err_y))
            continue;
        dd_error(chain, err_x, err_y);
        if (produced == out_words)
            return -1;
        put_symbols(out_re, out_im, produced++, syms, cpr_x, cpr_y);
    }
    return produced;
}
