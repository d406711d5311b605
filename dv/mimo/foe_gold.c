#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#define EST_DELAY 33
#define ANGLE_W 22
#define ATAN_STEPS 20
#define SYMBOL_RATE_HZ 61.44e9

static int lanes, syms, upd, words;
static int log2_avg, gain_shift, acq_words, en_word, write_word, write_value;
static double freq_hz;

static int16_t *in_s;   /* [word][pol][sym][part] */
static int16_t *out_s;  /* [word][pol][sym][part] */
static int16_t *rot_s;  /* [word][upd][cos, sin] */
static int32_t *freq_s; /* frequency in use by each word */
static int32_t *est_s;  /* estimate register seen with each word */
static int32_t last_freq, last_est;

static uint64_t rng_state;

static uint64_t rng_next(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static double rng_uniform(void) { return (double)(rng_next() >> 11) / 9007199254740992.0; }

static double rng_gauss(void) {
  double u = rng_uniform();
  double v = rng_uniform();
  if (u < 1e-300) u = 1e-300;
  return sqrt(-2.0 * log(u)) * cos(2.0 * M_PI * v);
}

static int64_t floor_shift(int64_t value, int shift) {
  if (shift == 0) return value;
  if (value >= 0) return value >> shift;
  return -((-value + ((int64_t)1 << shift) - 1) >> shift);
}

static int64_t round_sat(int64_t value, int shift, int width) {
  int64_t limit = ((int64_t)1 << (width - 1)) - 1;
  if (shift > 0) value += (int64_t)1 << (shift - 1);
  value = floor_shift(value, shift);
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return value;
}

static int64_t wrap(int64_t value, int width) {
  int64_t mask = ((int64_t)1 << width) - 1;
  value &= mask;
  if (value >= ((int64_t)1 << (width - 1))) value -= (int64_t)1 << width;
  return value;
}

static int16_t *sym_at(int16_t *base, int word, int pol, int sym) {
  return &base[(((size_t)word * 2 + pol) * syms + sym) * 2];
}

static int64_t cordic_angle(int64_t x, int64_t y) {
  int64_t angle = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    angle = -((int64_t)1 << (ANGLE_W - 1));
  }
  for (int i = 0; i < ATAN_STEPS; i++) {
    int64_t step = (int64_t)floor(ldexp(atan(ldexp(1.0, -i)) / (2.0 * M_PI), ANGLE_W) + 0.5);
    int64_t xs = floor_shift(x, i), ys = floor_shift(y, i);
    if (y >= 0) {
      x = x + ys;
      y = y - xs;
      angle += step;
    } else {
      x = x - ys;
      y = y + xs;
      angle -= step;
    }
    angle = wrap(angle, ANGLE_W);
  }
  return angle;
}

static void run_model(void) {
  int64_t phase = 0, freq = 0, est = 0, diff = 0;
  int diff_valid = 0;
  int64_t block_re = 0, block_im = 0;
  int count = 0;
  int64_t *pending = (int64_t *)malloc(sizeof(int64_t) * (words + EST_DELAY + 1));
  int *pending_valid = (int *)calloc(words + EST_DELAY + 1, sizeof(int));
  int16_t prev[2][2] = {{0, 0}, {0, 0}};

  for (int j = 0; j < words; j++) {
    int en = j >= en_word;
    int acq = j < acq_words;

    /* derotation */
    for (int k = 0; k < syms; k++) {
      int64_t p = 0;
      if (en) p = (((phase + (int64_t)k * freq + (1 << 13)) & 0xFFFFFF) >> 14);
      int64_t c = (int64_t)floor(2048.0 * cos(2.0 * M_PI * p / 1024.0) + 0.5);
      int64_t s = (int64_t)floor(2048.0 * sin(2.0 * M_PI * p / 1024.0) + 0.5);
      for (int pol = 0; pol < 2; pol++) {
        int16_t *z = sym_at(in_s, j, pol, k);
        int16_t *y = sym_at(out_s, j, pol, k);
        y[0] = (int16_t)round_sat(z[0] * c + z[1] * s, 11, 12);
        y[1] = (int16_t)round_sat(z[1] * c - z[0] * s, 11, 12);
      }
      if (k < upd) {
        rot_s[((size_t)j * upd + k) * 2] = (int16_t)c;
        rot_s[((size_t)j * upd + k) * 2 + 1] = (int16_t)s;
      }
    }
    freq_s[j] = (int32_t)freq;
    est_s[j] = (int32_t)est;

    /* loop registers at the end of the word */
    int64_t next_freq = freq;
    if (j == write_word) {
      next_freq = wrap(write_value, 24);
    } else if (diff_valid && en) {
      if (acq) {
        next_freq = est;
      } else {
        int64_t step = round_sat(diff, gain_shift, 24);
        next_freq = wrap(freq + step, 24);
      }
    }
    if (pending_valid[j]) {
      est = pending[j];
      diff = est - freq;
    }
    diff_valid = pending_valid[j] && j != write_word;
    phase = en ? wrap(phase + (int64_t)syms * freq, 24) : 0;
    freq = next_freq;

    /* estimator */
    int64_t word_re = 0, word_im = 0;
    for (int pol = 0; pol < 2; pol++)
      for (int k = 0; k < syms; k++) {
        int16_t *z = sym_at(in_s, j, pol, k);
        int64_t q_re, q_im;
        if (k == 0) {
          q_re = prev[pol][0];
          q_im = prev[pol][1];
        } else {
          q_re = sym_at(in_s, j, pol, k - 1)[0];
          q_im = sym_at(in_s, j, pol, k - 1)[1];
        }
        int64_t v_re = round_sat(z[0] * q_re + z[1] * q_im, 8, 16);
        int64_t v_im = round_sat(z[1] * q_re - z[0] * q_im, 8, 16);
        int64_t w_re = round_sat(v_re * v_re - v_im * v_im, 16, 16);
        int64_t w_im = round_sat(2 * v_re * v_im, 16, 16);
        int64_t u_re = round_sat(w_re * w_re - w_im * w_im, 4, 20);
        int64_t u_im = round_sat(2 * w_re * w_im, 4, 20);
        word_re += u_re;
        word_im += u_im;
      }
    for (int pol = 0; pol < 2; pol++) {
      prev[pol][0] = sym_at(in_s, j, pol, syms - 1)[0];
      prev[pol][1] = sym_at(in_s, j, pol, syms - 1)[1];
    }

    int first = count == 0;
    int last = count >= (1 << log2_avg) - 1;
    count = last ? 0 : count + 1;
    block_re = first ? word_re : block_re + word_re;
    block_im = first ? word_im : block_im + word_im;
    if (last && j + EST_DELAY < words + EST_DELAY + 1) {
      int64_t x = round_sat(block_re, log2_avg, 28);
      int64_t y = round_sat(block_im, log2_avg, 28);
      pending[j + EST_DELAY] = cordic_angle(x, y);
      pending_valid[j + EST_DELAY] = 1;
    }
  }
  last_freq = (int32_t)freq;
  last_est = (int32_t)est;
  free(pending);
  free(pending_valid);
}

#ifdef __cplusplus
extern "C" {
#endif

int fg_setup(int seed, int lanes_in, int upd_in, int words_in, int freq_mhz, int log2_in, int gain_in,
             int acq_in, int en_in, int write_at, int write_in, int snr_db) {
  lanes = lanes_in;
  syms = lanes / 2;
  upd = upd_in;
  words = words_in;
  freq_hz = freq_mhz * 1e6;
  log2_avg = log2_in;
  gain_shift = gain_in;
  acq_words = acq_in;
  en_word = en_in;
  write_word = write_at;
  write_value = write_in;
  rng_state = 0xD1B54A32D192ED03ull ^ (uint64_t)seed * 0x9E3779B97F4A7C15ull;

  in_s = (int16_t *)calloc((size_t)words * 2 * syms * 2, sizeof(int16_t));
  out_s = (int16_t *)calloc((size_t)words * 2 * syms * 2, sizeof(int16_t));
  rot_s = (int16_t *)calloc((size_t)words * upd * 2, sizeof(int16_t));
  freq_s = (int32_t *)calloc((size_t)words, sizeof(int32_t));
  est_s = (int32_t *)calloc((size_t)words, sizeof(int32_t));

  double noise = 512.0 * pow(10.0, -snr_db / 20.0);
  double phase0[2] = {2.0 * M_PI * rng_uniform(), 2.0 * M_PI * rng_uniform()};
  for (int j = 0; j < words; j++)
    for (int k = 0; k < syms; k++) {
      double n = (double)j * syms + k;
      double turn = fmod(freq_hz / SYMBOL_RATE_HZ * n, 1.0);
      for (int pol = 0; pol < 2; pol++) {
        double a_re = (rng_next() & 1) ? 512.0 : -512.0;
        double a_im = (rng_next() & 1) ? 512.0 : -512.0;
        double t = 2.0 * M_PI * turn + phase0[pol];
        double v[2] = {a_re * cos(t) - a_im * sin(t) + noise * rng_gauss(),
                       a_re * sin(t) + a_im * cos(t) + noise * rng_gauss()};
        int16_t *z = sym_at(in_s, j, pol, k);
        for (int part = 0; part < 2; part++) {
          long q = lround(v[part]);
          if (q > 2047) q = 2047;
          if (q < -2047) q = -2047;
          z[part] = (int16_t)q;
        }
      }
    }
  run_model();
  return 0;
}

int fg_in(int word, int pol, int sym, int part) { return sym_at(in_s, word, pol, sym)[part]; }

int fg_out(int word, int pol, int sym, int part) { return sym_at(out_s, word, pol, sym)[part]; }

int fg_rot(int word, int k, int part) { return rot_s[((size_t)word * upd + k) * 2 + part]; }

int fg_freq(int word) { return freq_s[word]; }

int fg_est(int word) { return est_s[word]; }

int fg_last_freq(void) { return last_freq; }

int fg_last_est(void) { return last_est; }

int fg_true_freq(void) { return (int)lround(freq_hz / SYMBOL_RATE_HZ * 16777216.0); }

#ifdef __cplusplus
}
#endif
