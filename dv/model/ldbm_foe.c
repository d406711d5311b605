#include <math.h>
#include <string.h>

#include "ldbm.h"

#define PI 3.14159265358979323846
#define TURN_MASK 0xffffffu
#define FINE_MASK 0xfffffffu
#define CORDIC_STEPS 20

static int32_t round_real(double value)
{
    return (int32_t)floor(value + 0.5);
}

static int64_t wrap(int64_t value, int width)
{
    return ldbm_sext((uint64_t)value, width);
}

int32_t ldbm_cordic_angle(int64_t x, int64_t y)
{
    int64_t angle = 0;
    int i;

    if (x < 0) {
        x = -x;
        y = -y;
        angle = -((int64_t)1 << 21);
    }
    for (i = 0; i < CORDIC_STEPS; i++) {
        int64_t step = round_real(4194304.0 * atan(ldexp(1.0, -i)) / (2.0 * PI));
        int64_t x_shift = ldbm_asr(x, i);
        int64_t y_shift = ldbm_asr(y, i);

        if (y >= 0) {
            x = wrap(x + y_shift, 31);
            y = wrap(y - x_shift, 31);
            angle += step;
        } else {
            x = wrap(x - y_shift, 31);
            y = wrap(y + x_shift, 31);
            angle -= step;
        }
        angle = wrap(angle, 22);
    }
    return (int32_t)angle;
}

void ldbm_foe_init(ldbm_foe *foe, int lanes, int upd)
{
    memset(foe, 0, sizeof(*foe));
    foe->lanes = lanes;
    foe->upd = upd;
    foe->discard_word = -1;
}

void ldbm_foe_write(ldbm_foe *foe, uint32_t freq)
{
    foe->write_pending = 1;
    foe->write_value = freq & TURN_MASK;
}

static void rotation(uint32_t phase, ldbm_cplx *value)
{
    int index = (int)(((phase + 8192u) & TURN_MASK) >> 14);

    value->re = round_real(2048.0 * cos(2.0 * PI * index / 1024.0));
    value->im = round_real(2048.0 * sin(2.0 * PI * index / 1024.0));
}

static void fourth_power(ldbm_cplx z, ldbm_cplx q, int64_t *sum_re, int64_t *sum_im)
{
    int64_t v_re = ldbm_round((int64_t)z.re * q.re + (int64_t)z.im * q.im, 8, 16);
    int64_t v_im = ldbm_round((int64_t)z.im * q.re - (int64_t)z.re * q.im, 8, 16);
    int64_t w_re = ldbm_round(v_re * v_re - v_im * v_im, 16, 16);
    int64_t w_im = ldbm_round(2 * v_re * v_im, 16, 16);

    *sum_re += ldbm_round(w_re * w_re - w_im * w_im, 4, 20);
    *sum_im += ldbm_round(2 * w_re * w_im, 4, 20);
}

void ldbm_foe_step(ldbm_foe *foe, const ldbm_foe_cfg *cfg, const ldbm_cplx *x, const ldbm_cplx *y,
                   ldbm_cplx *x_out, ldbm_cplx *y_out, ldbm_cplx *rot)
{
    int syms = foe->lanes / 2;
    long word = foe->words;
    int64_t word_re = 0;
    int64_t word_im = 0;
    int written = 0;
    int estimated = 0;
    int corrected = 0;
    int32_t correction = 0;
    int hold;
    int k;
    int i;

    foe->freq_used[word % LDBM_FOE_QUEUE] = foe->freq;

    /* nco and derotator */
    for (k = 0; k < syms; k++) {
        ldbm_cplx c;

        if (cfg->foe_en)
            rotation((foe->phase + (uint32_t)k * foe->freq) & TURN_MASK, &c);
        else {
            c.re = 2048;
            c.im = 0;
        }
        x_out[k] = ldbm_cround((int64_t)x[k].re * c.re + (int64_t)x[k].im * c.im,
                               (int64_t)x[k].im * c.re - (int64_t)x[k].re * c.im, 11, 12);
        y_out[k] = ldbm_cround((int64_t)y[k].re * c.re + (int64_t)y[k].im * c.im,
                               (int64_t)y[k].im * c.re - (int64_t)y[k].re * c.im, 11, 12);
        if (k < foe->upd)
            rot[k] = c;
    }
    foe->phase = cfg->foe_en ? (foe->phase + (uint32_t)syms * foe->freq) & TURN_MASK : 0;

    /* estimator */
    for (k = 0; k < syms; k++) {
        fourth_power(x[k], k ? x[k - 1] : foe->last[0], &word_re, &word_im);
        fourth_power(y[k], k ? y[k - 1] : foe->last[1], &word_re, &word_im);
    }
    foe->last[0] = x[syms - 1];
    foe->last[1] = y[syms - 1];

    if (foe->block_count == 0)
        foe->block_sum_re = foe->block_sum_im = 0;
    foe->block_sum_re += word_re;
    foe->block_sum_im += word_im;
    if (foe->block_count >= (1 << cfg->log2_avg) - 1) {
        ldbm_foe_update *update = &foe->queue[foe->queued++ % LDBM_FOE_QUEUE];

        update->due = (int)(word + LDBM_FOE_DELAY - 2);
        update->estimate = (int32_t)ldbm_sext(
            (uint64_t)ldbm_cordic_angle(ldbm_round(foe->block_sum_re, cfg->log2_avg, 28),
                                        ldbm_round(foe->block_sum_im, cfg->log2_avg, 28)),
            22);
        foe->block_count = 0;
    } else
        foe->block_count++;

    /* estimate and difference two words before the change */
    for (i = 0; i < LDBM_FOE_QUEUE; i++) {
        ldbm_foe_update *update = &foe->queue[i];

        if (update->due == word && i < foe->queued) {
            foe->estimate = update->estimate;
            update->difference = (int32_t)(update->estimate - ldbm_sext(foe->freq_used[word % LDBM_FOE_QUEUE], 24));
            update->gain_shift = cfg->gain_shift;
        }
    }

    /* frequency change after this word */
    hold = foe->hold;
    if (word >= LDBM_FOE_D_FT - 1) {
        long source = word - (LDBM_FOE_D_FT - 1);

        if (source < foe->corrections && foe->corrections - source <= LDBM_FOE_CORRECTIONS) {
            correction = foe->correction[source % LDBM_FOE_CORRECTIONS];
            corrected = 1;
        } else
            foe->late_corrections++;
    }

    if (foe->write_pending) {
        foe->freq = foe->write_value;
        foe->frac = 0;
        foe->track_sum = 0;
        foe->write_pending = 0;
        foe->discard_word = word + 1;
        written = 1;
    }
    for (i = 0; i < LDBM_FOE_QUEUE && i < foe->queued; i++) {
        ldbm_foe_update *update = &foe->queue[i];

        if (update->due + 1 != word)
            continue;
        update->due = -10;
        if (written || foe->discard_word == word || !cfg->foe_en || cfg->track || cfg->freeze)
            continue;
        if (cfg->acq)
            foe->freq = (uint32_t)update->estimate & TURN_MASK;
        else
            foe->freq = (uint32_t)(foe->freq + ldbm_round(update->difference, update->gain_shift, 24)) & TURN_MASK;
        foe->frac = 0;
        foe->track_sum = 0;
        estimated = 1;
    }

    /* decision-aided correction */
    if (corrected && !written && cfg->foe_en && cfg->track && !cfg->freeze && hold == 0) {
        uint32_t fine = ((foe->freq << 4) + foe->frac + (uint32_t)correction) & FINE_MASK;

        foe->freq = fine >> 4;
        foe->frac = fine & 15u;
        foe->track_sum = (foe->track_sum + (uint32_t)correction) & FINE_MASK;
        foe->applied_corrections++;
    }

    if (written || estimated || !cfg->foe_en)
        foe->hold = LDBM_FOE_D_FT;
    else if (foe->hold)
        foe->hold--;
    foe->words++;
}

/* correction of the next output word of the cpr, with the gain of the clock that multiplies it */
void ldbm_foe_increment(ldbm_foe *foe, int increment, int gain)
{
    int syms = foe->lanes / 2;
    int shift = 7;

    while (syms > 1) {
        syms >>= 1;
        shift--;
    }
    foe->correction[foe->corrections % LDBM_FOE_CORRECTIONS] = (int32_t)(gain * increment) * (1 << shift);
    foe->corrections++;
}
