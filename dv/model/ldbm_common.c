#include "ldbm.h"

int64_t ldbm_asr(int64_t value, int shift)
{
    if (shift <= 0)
        return value * ((int64_t)1 << -shift);
    /* floor division keeps the shift arithmetic on every compiler */
    if (value >= 0)
        return value >> shift;
    return -((-value - 1) >> shift) - 1;
}

int32_t ldbm_sat(int64_t value, int width)
{
    int64_t limit = ((int64_t)1 << (width - 1)) - 1;

    if (value > limit)
        return (int32_t)limit;
    if (value < -limit)
        return (int32_t)-limit;
    return (int32_t)value;
}

int32_t ldbm_round(int64_t value, int shift, int width)
{
    if (shift > 0)
        value += (int64_t)1 << (shift - 1);
    return ldbm_sat(ldbm_asr(value, shift), width);
}

int32_t ldbm_round_even(int64_t value, int shift, int width)
{
    if (shift > 0)
        value += ((int64_t)1 << (shift - 1)) - 1 + (ldbm_asr(value, shift) & 1);
    return ldbm_sat(ldbm_asr(value, shift), width);
}

ldbm_cplx ldbm_cround_even(int64_t re, int64_t im, int shift, int width)
{
    ldbm_cplx out;

    out.re = ldbm_round_even(re, shift, width);
    out.im = ldbm_round_even(im, shift, width);
    return out;
}

ldbm_cplx ldbm_cround(int64_t re, int64_t im, int shift, int width)
{
    ldbm_cplx out;

    out.re = ldbm_round(re, shift, width);
    out.im = ldbm_round(im, shift, width);
    return out;
}

int64_t ldbm_sext(uint64_t value, int width)
{
    uint64_t mask = width >= 64 ? ~(uint64_t)0 : (((uint64_t)1 << width) - 1);

    value &= mask;
    if (width < 64 && (value >> (width - 1)) & 1)
        value |= ~mask;
    return (int64_t)value;
}

uint64_t ldbm_get_bits(const uint32_t *bus, int lsb, int width)
{
    uint64_t value = 0;
    int bit;

    for (bit = 0; bit < width; bit++) {
        int pos = lsb + bit;
        value |= (uint64_t)((bus[pos >> 5] >> (pos & 31)) & 1) << bit;
    }
    return value;
}

void ldbm_put_bits(uint32_t *bus, int lsb, int width, uint64_t value)
{
    int bit;

    for (bit = 0; bit < width; bit++) {
        int pos = lsb + bit;
        uint32_t mask = (uint32_t)1 << (pos & 31);
        if ((value >> bit) & 1)
            bus[pos >> 5] |= mask;
        else
            bus[pos >> 5] &= ~mask;
    }
}

void ldbm_unpack_bus(const uint32_t *bus, int lanes, int width, ldbm_cplx *out)
{
    int lane;

    for (lane = 0; lane < lanes; lane++) {
        out[lane].re = (int32_t)ldbm_sext(ldbm_get_bits(bus, 2 * width * lane, width), width);
        out[lane].im = (int32_t)ldbm_sext(ldbm_get_bits(bus, 2 * width * lane + width, width), width);
    }
}

void ldbm_pack_bus(const ldbm_cplx *in, int lanes, int width, uint32_t *bus)
{
    int lane;

    for (lane = 0; lane < lanes; lane++) {
        ldbm_put_bits(bus, 2 * width * lane, width, (uint64_t)(int64_t)in[lane].re);
        ldbm_put_bits(bus, 2 * width * lane + width, width, (uint64_t)(int64_t)in[lane].im);
    }
}

void ldbm_lookahead_init(ldbm_lookahead *hold, int lanes)
{
    int lane;

    hold->count = 0;
    hold->prev.valid = 0;
    hold->prev.token = 0;
    for (lane = 0; lane < lanes; lane++) {
        hold->prev.x[lane].re = hold->prev.x[lane].im = 0;
        hold->prev.y[lane].re = hold->prev.y[lane].im = 0;
    }
    hold->cur = hold->prev;
}

void ldbm_lookahead_advance(ldbm_lookahead *hold, const ldbm_word *in)
{
    if (hold->count)
        hold->prev = hold->cur;
    hold->cur = *in;
    hold->count++;
}

void ldbm_lookahead_drop_token(ldbm_lookahead *hold)
{
    hold->prev.token = 0;
    hold->cur.token = 0;
}
