#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "adc_model.h"

#define MAX_KEYS 64
#define MAX_BURSTS 8

static const double pi = 3.14159265358979323846;

static struct {
    char base[512];
    char key[MAX_KEYS][32];
    char value[MAX_KEYS][64];
    int keys;
    int lanes;
    long samples;
    float *field;
    double gain;
    double skew[4];
    double dc[4];
    double q_gain[2];
    double q_phase[2];
    double clip_gain;
    int bursts;
    long burst_start[MAX_BURSTS];
    long burst_words[MAX_BURSTS];
    double burst_gain[MAX_BURSTS];
    long word;
    double phase;
    int last_code;
} adc;

static const char *lookup(const char *key)
{
    int i;

    for (i = 0; i < adc.keys; i++)
        if (strcmp(adc.key[i], key) == 0)
            return adc.value[i];
    return NULL;
}

int adc_cfg_int(const char *key, int fallback)
{
    const char *value = lookup(key);

    return value ? (int)strtol(value, NULL, 0) : fallback;
}

double adc_cfg_real(const char *key, double fallback)
{
    const char *value = lookup(key);

    return value ? strtod(value, NULL) : fallback;
}

static int read_cfg(const char *path)
{
    FILE *file = fopen(path, "r");
    char line[160];

    if (!file)
        return -1;
    adc.keys = 0;
    while (fgets(line, sizeof(line), file) && adc.keys < MAX_KEYS) {
        char *equal = strchr(line, '=');
        char *end;

        if (!equal)
            continue;
        *equal = 0;
        end = equal + 1 + strcspn(equal + 1, "\r\n");
        *end = 0;
        snprintf(adc.key[adc.keys], sizeof(adc.key[0]), "%s", line);
        snprintf(adc.value[adc.keys], sizeof(adc.value[0]), "%s", equal + 1);
        adc.keys++;
    }
    fclose(file);
    return 0;
}

static double window_sinc(double x)
{
    double half = ADC_TAPS / 2;
    double sinc = fabs(x) < 1e-12 ? 1.0 : sin(pi * x) / (pi * x);
    double w;

    if (fabs(x) >= half)
        return 0.0;
    w = 0.42 + 0.5 * cos(pi * x / half) + 0.08 * cos(2 * pi * x / half);
    return sinc * w;
}

/* complex field of one polarization at a time in samples */
static void interpolate(int pol, double t, double *re, double *im)
{
    long first = (long)floor(t) - ADC_TAPS / 2 + 1;
    long m;

    *re = *im = 0.0;
    for (m = first; m < first + ADC_TAPS; m++) {
        double h;

        if (m < 0 || m >= adc.samples)
            continue;
        h = window_sinc(t - (double)m);
        *re += h * adc.field[4 * m + 2 * pol];
        *im += h * adc.field[4 * m + 2 * pol + 1];
    }
}

int adc_open(const char *base)
{
    char path[600];
    FILE *file;
    double power = 0.0;
    long i;
    int k;

    snprintf(adc.base, sizeof(adc.base), "%s", base);
    snprintf(path, sizeof(path), "%s.cfg", base);
    if (read_cfg(path))
        return -1;
    adc.lanes = adc_cfg_int("lanes", 16);
    adc.samples = adc_cfg_int("samples", 0);

    free(adc.field);
    adc.field = (float *)malloc(sizeof(float) * 4 * (size_t)adc.samples);
    snprintf(path, sizeof(path), "%s.c64", base);
    file = fopen(path, "rb");
    if (!file || !adc.field)
        return -2;
    if (fread(adc.field, sizeof(float) * 4, (size_t)adc.samples, file) != (size_t)adc.samples) {
        fclose(file);
        return -3;
    }
    fclose(file);

    for (i = 0; i < 4 * adc.samples; i++)
        power += (double)adc.field[i] * adc.field[i];
    adc.gain = adc_cfg_real("rms", 32.0) / sqrt(power / (4.0 * adc.samples));

    for (k = 0; k < 4; k++) {
        char key[16];

        snprintf(key, sizeof(key), "skew%d", k);
        adc.skew[k] = adc_cfg_real(key, 0.0);
        snprintf(key, sizeof(key), "dc%d", k);
        adc.dc[k] = adc_cfg_real(key, 0.0);
    }
    for (k = 0; k < 2; k++) {
        char key[16];

        snprintf(key, sizeof(key), "q_gain%d", k);
        adc.q_gain[k] = adc_cfg_real(key, 1.0);
        snprintf(key, sizeof(key), "q_phase%d", k);
        adc.q_phase[k] = adc_cfg_real(key, 0.0);
    }
    adc.clip_gain = adc_cfg_real("clip_gain", 1.0);
    for (adc.bursts = 0; adc.bursts < MAX_BURSTS; adc.bursts++) {
        char key[32];

        snprintf(key, sizeof(key), "burst%d_start", adc.bursts);
        if (!lookup(key))
            break;
        adc.burst_start[adc.bursts] = adc_cfg_int(key, 0);
        snprintf(key, sizeof(key), "burst%d_words", adc.bursts);
        adc.burst_words[adc.bursts] = adc_cfg_int(key, 0);
        snprintf(key, sizeof(key), "burst%d_gain", adc.bursts);
        adc.burst_gain[adc.bursts] = adc_cfg_real(key, adc.clip_gain);
    }
    adc_restart();
    return 0;
}

void adc_restart(void)
{
    adc.word = 0;
    adc.phase = 0.0;
    adc.last_code = 0;
}

static int quantize(double value)
{
    double code = floor(value + 0.5);

    if (code > 127.0)
        return 127;
    if (code < -128.0)
        return -128;
    return (int)code;
}

static void put_code(svBitVecVal *bus, int lane, int code)
{
    int bit = 8 * lane;
    uint32_t mask = 0xffu << (bit % 32);

    bus[bit / 32] = (bus[bit / 32] & ~mask) | (((uint32_t)code & 0xffu) << (bit % 32));
}

void adc_next(int tr_phase, svBitVecVal *xi, svBitVecVal *xq, svBitVecVal *yi, svBitVecVal *yq)
{
    svBitVecVal *bus[4];
    int step = (tr_phase - adc.last_code) & 0xffff;
    double gain = adc.gain;
    int lane;
    int k;

    /* a step across the wrap is taken the short way round */
    if (step >= 0x8000)
        step -= 0x10000;
    adc.phase += step / 65536.0;
    adc.last_code = tr_phase & 0xffff;

    for (k = 0; k < adc.bursts; k++)
        if (adc.word >= adc.burst_start[k] && adc.word < adc.burst_start[k] + adc.burst_words[k])
            gain *= adc.burst_gain[k];

    bus[0] = xi;
    bus[1] = xq;
    bus[2] = yi;
    bus[3] = yq;
    for (lane = 0; lane < adc.lanes; lane++) {
        double n = (double)(adc.word * adc.lanes + lane) + adc.phase;

        for (k = 0; k < 4; k++) {
            int pol = k / 2;
            double re;
            double im;
            double value;

            interpolate(pol, n + adc.skew[k], &re, &im);
            if (k % 2 == 0)
                value = re;
            else
                value = adc.q_gain[pol] * (sin(adc.q_phase[pol]) * re + cos(adc.q_phase[pol]) * im);
            put_code(bus[k], lane, quantize(gain * value + adc.dc[k]));
        }
    }
    adc.word++;
}
