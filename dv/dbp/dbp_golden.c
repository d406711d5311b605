#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_LANES 256
#define SECTIONS 6
#define HALF_TAPS 13
#define QUEUE_WORDS 512
#define SAMPLE_MAX 511

enum { COUNT_POWER_CLIP, COUNT_SMOOTH_CLIP, COUNT_PHASE_AT_MAX, COUNT_PHASE_CLIP,
       COUNT_NL_SAT, COUNT_FIR_SAT, COUNT_TAYLOR2_SAMPLES, COUNT_SMOOTH_WORDS, COUNT_KINDS };

typedef struct {
    int bypass;
    int taylor2;
    int smooth_en;
    int taps;
    int gamma;
    int c0, c1, c2;
    int coef_re[HALF_TAPS];
    int coef_im[HALF_TAPS];
} settings_t;

typedef struct {
    int xi[MAX_LANES], xq[MAX_LANES], yi[MAX_LANES], yq[MAX_LANES];
    int token;
} word_t;

typedef struct {
    settings_t active;
    int seen;
    word_t older;
    word_t held;
} unit_t;

static int lanes = 16;
static settings_t shadow[SECTIONS];
static unit_t nl_unit[SECTIONS];
static unit_t fir_unit[SECTIONS];
static word_t input_word;
static word_t queue[QUEUE_WORDS];
static int queue_head, queue_count;
static long counts[COUNT_KINDS];

static int64_t floor_shift(int64_t value, int shift)
{
    int64_t divisor = (int64_t)1 << shift;
    int64_t quotient = value / divisor;
    if (value % divisor != 0 && value < 0)
        quotient -= 1;
    return quotient;
}

static int64_t round_shift(int64_t value, int shift)
{
    return floor_shift(value + ((int64_t)1 << (shift - 1)), shift);
}

static int saturate(int64_t value, long *counter)
{
    if (value > SAMPLE_MAX) {
        (*counter)++;
        return SAMPLE_MAX;
    }
    if (value < -SAMPLE_MAX) {
        (*counter)++;
        return -SAMPLE_MAX;
    }
    return (int)value;
}

static int64_t clip(int64_t value, int64_t limit, long *counter)
{
    if (value > limit) {
        (*counter)++;
        return limit;
    }
    return value;
}

static void reset_settings(settings_t *s)
{
    memset(s, 0, sizeof(*s));
    s->bypass = 1;
    s->taps = 25;
    s->c0 = 512;
    s->coef_re[0] = 256;
}

/* stream window: index -lanes..2*lanes-1 around the held word */
static int window_sample(const unit_t *unit, const word_t *next, int index, int part)
{
    const word_t *word;
    if (index < 0) {
        if (unit->seen < 2)
            return 0;
        word = &unit->older;
        index += lanes;
    } else if (index >= lanes) {
        word = next;
        index -= lanes;
    } else {
        word = &unit->held;
    }
    switch (part) {
    case 0: return word->xi[index];
    case 1: return word->xq[index];
    case 2: return word->yi[index];
    default: return word->yq[index];
    }
}

static int64_t power_word(const unit_t *unit, const word_t *next, int index)
{
    int64_t power = 0;
    for (int part = 0; part < 4; part++) {
        int64_t sample = window_sample(unit, next, index, part);
        power += sample * sample;
    }
    return clip(round_shift(power, 4), 65535, &counts[COUNT_POWER_CLIP]);
}

static void nl_compute(unit_t *unit, const word_t *next, word_t *out)
{
    const settings_t *s = &unit->active;
    int c0 = s->smooth_en ? s->c0 : 512;
    int c1 = s->smooth_en ? s->c1 : 0;
    int c2 = s->smooth_en ? s->c2 : 0;
    int64_t gamma = s->bypass ? 0 : s->gamma;

    if (s->smooth_en && gamma > 0)
        counts[COUNT_SMOOTH_WORDS]++;

    for (int lane = 0; lane < lanes; lane++) {
        int64_t sum = c0 * power_word(unit, next, lane)
            + c1 * (power_word(unit, next, lane - 1) + power_word(unit, next, lane + 1))
            + c2 * (power_word(unit, next, lane - 2) + power_word(unit, next, lane + 2));
        int64_t smoothed = clip(round_shift(sum, 9), 65535, &counts[COUNT_SMOOTH_CLIP]);
        int64_t phase = round_shift(gamma * smoothed, 18);
        if (phase == 4095)
            counts[COUNT_PHASE_AT_MAX]++;
        phase = clip(phase, 4095, &counts[COUNT_PHASE_CLIP]);
        int64_t half_square = s->taylor2 ? round_shift(phase * phase, 12) : 0;
        if (half_square > 0)
            counts[COUNT_TAYLOR2_SAMPLES]++;

        int64_t xi = unit->held.xi[lane], xq = unit->held.xq[lane];
        int64_t yi = unit->held.yi[lane], yq = unit->held.yq[lane];
        out->xi[lane] = saturate(round_shift(2048 * xi - half_square * xi + phase * xq, 11),
                                 &counts[COUNT_NL_SAT]);
        out->xq[lane] = saturate(round_shift(2048 * xq - half_square * xq - phase * xi, 11),
                                 &counts[COUNT_NL_SAT]);
        out->yi[lane] = saturate(round_shift(2048 * yi - half_square * yi + phase * yq, 11),
                                 &counts[COUNT_NL_SAT]);
        out->yq[lane] = saturate(round_shift(2048 * yq - half_square * yq - phase * yi, 11),
                                 &counts[COUNT_NL_SAT]);
    }
}

static void fir_compute(unit_t *unit, const word_t *next, word_t *out)
{
    const settings_t *s = &unit->active;
    int re[HALF_TAPS], im[HALF_TAPS];
    int taps = s->taps | 1;
    if (taps < 5)
        taps = 5;
    if (taps > 25)
        taps = 25;
    for (int j = 0; j < HALF_TAPS; j++) {
        int kept = 2 * j + 1 <= taps;
        re[j] = s->bypass ? (j == 0 ? 256 : 0) : (kept ? s->coef_re[j] : 0);
        im[j] = s->bypass ? 0 : (kept ? s->coef_im[j] : 0);
    }

    for (int lane = 0; lane < lanes; lane++) {
        for (int pol = 0; pol < 2; pol++) {
            int64_t acc_i = 0, acc_q = 0;
            for (int j = 0; j < HALF_TAPS; j++) {
                int64_t si = window_sample(unit, next, lane - j, 2 * pol);
                int64_t sq = window_sample(unit, next, lane - j, 2 * pol + 1);
                if (j > 0) {
                    si += window_sample(unit, next, lane + j, 2 * pol);
                    sq += window_sample(unit, next, lane + j, 2 * pol + 1);
                }
                acc_i += re[j] * si - im[j] * sq;
                acc_q += re[j] * sq + im[j] * si;
            }
            int yi = saturate(round_shift(acc_i, 8), &counts[COUNT_FIR_SAT]);
            int yq = saturate(round_shift(acc_q, 8), &counts[COUNT_FIR_SAT]);
            if (pol == 0) {
                out->xi[lane] = yi;
                out->xq[lane] = yq;
            } else {
                out->yi[lane] = yi;
                out->yq[lane] = yq;
            }
        }
    }
}

typedef void (*compute_fn)(unit_t *, const word_t *, word_t *);

/* returns 1 when the unit emits a word */
static int unit_push(unit_t *unit, int section, compute_fn compute, const word_t *in, word_t *out)
{
    int emitted = 0;
    if (unit->seen > 0) {
        if (unit->held.token)
            unit->active = shadow[section];
        compute(unit, in, out);
        out->token = unit->held.token;
        emitted = 1;
    }
    unit->older = unit->held;
    unit->held = *in;
    if (unit->seen < 2)
        unit->seen++;
    return emitted;
}

void dbp_golden_reset(int lane_count)
{
    lanes = lane_count;
    memset(nl_unit, 0, sizeof(nl_unit));
    memset(fir_unit, 0, sizeof(fir_unit));
    memset(counts, 0, sizeof(counts));
    for (int s = 0; s < SECTIONS; s++) {
        reset_settings(&shadow[s]);
        nl_unit[s].active = shadow[s];
        fir_unit[s].active = shadow[s];
    }
    queue_head = 0;
    queue_count = 0;
}

void dbp_golden_shadow(int section, int bypass, int taylor2, int smooth_en, int taps, int gamma,
                       int smooth)
{
    settings_t *s = &shadow[section];
    s->bypass = bypass & 1;
    s->taylor2 = taylor2 & 1;
    s->smooth_en = smooth_en & 1;
    s->taps = taps & 31;
    s->gamma = gamma & 0xffff;
    s->c0 = smooth & 0x3ff;
    s->c1 = (smooth >> 10) & 0x3ff;
    s->c2 = (smooth >> 20) & 0x3ff;
}

void dbp_golden_coef(int section, int tap, int re, int im)
{
    shadow[section].coef_re[tap] = re;
    shadow[section].coef_im[tap] = im;
}

void dbp_golden_commit_now(void)
{
    for (int s = 0; s < SECTIONS; s++) {
        nl_unit[s].active = shadow[s];
        fir_unit[s].active = shadow[s];
        nl_unit[s].held.token = 0;
        fir_unit[s].held.token = 0;
    }
}

void dbp_golden_in_sample(int lane, int xi, int xq, int yi, int yq)
{
    input_word.xi[lane] = xi;
    input_word.xq[lane] = xq;
    input_word.yi[lane] = yi;
    input_word.yq[lane] = yq;
}

/* returns the number of chain output words waiting */
int dbp_golden_push(int token)
{
    word_t stage_word = input_word;
    word_t result;
    stage_word.token = token & 1;
    for (int s = 0; s < SECTIONS; s++) {
        if (!unit_push(&nl_unit[s], s, nl_compute, &stage_word, &result))
            return queue_count;
        stage_word = result;
        if (!unit_push(&fir_unit[s], s, fir_compute, &stage_word, &result))
            return queue_count;
        stage_word = result;
    }
    if (queue_count == QUEUE_WORDS)
        abort();
    queue[(queue_head + queue_count) % QUEUE_WORDS] = stage_word;
    queue_count++;
    return queue_count;
}

int dbp_golden_out_count(void)
{
    return queue_count;
}

/* part 0 X I, 1 X Q, 2 Y I, 3 Y Q, 4 token */
int dbp_golden_out(int lane, int part)
{
    const word_t *word = &queue[queue_head];
    switch (part) {
    case 0: return word->xi[lane];
    case 1: return word->xq[lane];
    case 2: return word->yi[lane];
    case 3: return word->yq[lane];
    default: return word->token;
    }
}

void dbp_golden_pop(void)
{
    if (queue_count > 0) {
        queue_head = (queue_head + 1) % QUEUE_WORDS;
        queue_count--;
    }
}

int dbp_golden_count(int kind)
{
    long value = (kind >= 0 && kind < COUNT_KINDS) ? counts[kind] : 0;
    return value > 0x7fffffff ? 0x7fffffff : (int)value;
}

#ifdef __cplusplus
}
#endif
