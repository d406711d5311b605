#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#define NTAPS 15
#define CENTRE 7
#define FILTERS 4
#define MODE_DELAY 96
#define D_UPD 103
#define SKIP_RESET (D_UPD + 1)
#define SKIP_INIT D_UPD
#define MAX_LANES 64
#define MAX_UPD 16

enum { SCEN_FILTER = 0, SCEN_CMA = 1, SCEN_DD = 2 };

static int lanes, syms, upd, words;
static int scenario, mu_shift, r2, taps_before, taps_after, token_word, dd_word;
static int gap_percent;

static int16_t *in_s;   /* [word][pol][lane][part] */
static int16_t *out_s;  /* [word][pol][sym][part] */
static int16_t *dd_err; /* [word][pol][upd][part] */
static int8_t *tx_sym;  /* [pol][symbol][part] */
static int32_t image[FILTERS][NTAPS][2];
static int32_t acc[FILTERS][NTAPS][2];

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

static int tap_count(int written) { return written < 7 ? 7 : (written | 1); }

static int sample(int pol, int64_t index, int part) {
  if (index < 0) return 0;
  int word = (int)(index / lanes);
  int lane = (int)(index % lanes);
  return in_s[(((size_t)word * 2 + pol) * lanes + lane) * 2 + part];
}

static int16_t *out_at(int word, int pol, int sym) {
  return &out_s[(((size_t)word * 2 + pol) * syms + sym) * 2];
}

static int16_t *dd_at(int word, int pol, int k) {
  return &dd_err[(((size_t)word * 2 + pol) * upd + k) * 2];
}

/* input stimulus */
static void make_random_input(void) {
  for (size_t i = 0; i < (size_t)words * 2 * lanes * 2; i++)
    in_s[i] = (int16_t)((int)(rng_next() % 1023) - 511);
}

static double raised_cosine(double t) {
  const double beta = 0.25;
  double denom = 1.0 - 4.0 * beta * beta * t * t;
  double sinc = (fabs(t) < 1e-12) ? 1.0 : sin(M_PI * t) / (M_PI * t);
  if (fabs(denom) < 1e-9) return M_PI / 4.0 * sinc;
  return sinc * cos(M_PI * beta * t) / denom;
}

static void make_qpsk_input(void) {
  int symbols = words * syms + 64;
  int span = 10;
  double theta = (30.0 + 30.0 * rng_uniform()) * M_PI / 180.0;
  double phi_a = 2.0 * M_PI * rng_uniform();
  double phi_b = 2.0 * M_PI * rng_uniform();
  double a_re = cos(theta) * cos(phi_a), a_im = cos(theta) * sin(phi_a);
  double b_re = sin(theta) * cos(phi_b), b_im = sin(theta) * sin(phi_b);
  double noise = 128.0 * pow(10.0, -25.0 / 20.0);

  tx_sym = (int8_t *)malloc((size_t)2 * symbols * 2);
  for (int i = 0; i < 2 * symbols * 2; i++) tx_sym[i] = (rng_next() & 1) ? 1 : -1;

  for (int n = 0; n < words * lanes; n++) {
    double field[2][2] = {{0, 0}, {0, 0}};
    int centre = n / 2;
    for (int m = centre - span; m <= centre + span; m++) {
      if (m < 0 || m >= symbols) continue;
      double g = raised_cosine((n - 2.0 * m) / 2.0);
      for (int pol = 0; pol < 2; pol++)
        for (int part = 0; part < 2; part++) field[pol][part] += g * tx_sym[(pol * symbols + m) * 2 + part];
    }

    /* unitary Jones matrix [a, -conj(b); b, conj(a)] */
    double x_re = field[0][0], x_im = field[0][1], y_re = field[1][0], y_im = field[1][1];
    double rx_re = a_re * x_re - a_im * x_im - (b_re * y_re + b_im * y_im);
    double rx_im = a_re * x_im + a_im * x_re - (b_re * y_im - b_im * y_re);
    double ry_re = b_re * x_re - b_im * x_im + (a_re * y_re + a_im * y_im);
    double ry_im = b_re * x_im + b_im * x_re + (a_re * y_im - a_im * y_re);
    double value[2][2] = {{rx_re, rx_im}, {ry_re, ry_im}};

    for (int pol = 0; pol < 2; pol++)
      for (int part = 0; part < 2; part++) {
        double v = 128.0 * value[pol][part] + noise * rng_gauss();
        long q = lround(v);
        if (q > 511) q = 511;
        if (q < -511) q = -511;
        in_s[(((size_t)(n / lanes) * 2 + pol) * lanes + n % lanes) * 2 + part] = (int16_t)q;
      }
  }
}

/* word-level model */
static int mode_at(int word) {
  if (scenario == SCEN_FILTER) return 0;
  if (scenario == SCEN_DD && word >= dd_word) return 3;
  return 1;
}

static void filter_word(int word, int count) {
  int reach = count / 2;
  for (int sym = 0; sym < syms; sym++) {
    int64_t c = (int64_t)lanes * word + 2 * sym;
    for (int out = 0; out < 2; out++) {
      int64_t sum_re = 0, sum_im = 0;
      for (int in = 0; in < 2; in++)
        for (int tap = 0; tap < NTAPS; tap++) {
          if (abs(tap - CENTRE) > reach) continue;
          int64_t h_re = floor_shift(acc[2 * out + in][tap][0], 8);
          int64_t h_im = floor_shift(acc[2 * out + in][tap][1], 8);
          int64_t s_re = sample(in, c + CENTRE - tap, 0);
          int64_t s_im = sample(in, c + CENTRE - tap, 1);
          sum_re += s_re * h_re - s_im * h_im;
          sum_im += s_re * h_im + s_im * h_re;
        }
      int16_t *z = out_at(word, out, sym);
      z[0] = (int16_t)round_sat(sum_re, 11, 12);
      z[1] = (int16_t)round_sat(sum_im, 11, 12);
    }
  }
}

static void error_of(int word, int mode, int pol, int k, int64_t e[2]) {
  const int16_t *z = out_at(word, pol, k);
  if (mode == 3) {
    const int16_t *d = dd_at(word, pol, k);
    e[0] = d[0];
    e[1] = d[1];
    return;
  }
  int64_t power = (int64_t)z[0] * z[0] + (int64_t)z[1] * z[1];
  int64_t radius = round_sat(r2 - power, 8, 16);
  e[0] = round_sat(z[0] * radius, 10, 16);
  e[1] = round_sat(z[1] * radius, 10, 16);
}

static void apply_update(int row, int mode, int count) {
  int reach = count / 2;
  int64_t err[2][MAX_UPD][2];
  for (int pol = 0; pol < 2; pol++)
    for (int k = 0; k < upd; k++) error_of(row, mode, pol, k, err[pol][k]);

  for (int f = 0; f < FILTERS; f++) {
    int out = f / 2, in = f % 2;
    for (int tap = 0; tap < NTAPS; tap++) {
      int64_t g_re = 0, g_im = 0;
      for (int k = 0; k < upd; k++) {
        int64_t c = (int64_t)lanes * row + 2 * k + CENTRE - tap;
        int64_t s_re = sample(in, c, 0), s_im = sample(in, c, 1);
        g_re += err[out][k][0] * s_re + err[out][k][1] * s_im;
        g_im += err[out][k][1] * s_re - err[out][k][0] * s_im;
      }
      int64_t delta[2] = {round_sat(g_re, mu_shift, 24), round_sat(g_im, mu_shift, 24)};
      for (int part = 0; part < 2; part++) {
        if (abs(tap - CENTRE) > reach) {
          acc[f][tap][part] = 0;
        } else {
          int64_t sum = (int64_t)acc[f][tap][part] + delta[part];
          acc[f][tap][part] = (int32_t)round_sat(sum, 0, 24);
        }
      }
    }
  }
}

static void decide(int word) {
  for (int pol = 0; pol < 2; pol++)
    for (int k = 0; k < upd; k++) {
      const int16_t *z = out_at(word, pol, k);
      int16_t *d = dd_at(word, pol, k);
      for (int part = 0; part < 2; part++) {
        int decision = z[part] >= 0 ? 512 : -512;
        d[part] = (int16_t)round_sat(decision - z[part], 0, 12);
      }
    }
}

static void run_model(int init_image) {
  int skip = SKIP_RESET;
  memset(acc, 0, sizeof(acc));
  acc[0][CENTRE][0] = 1 << 21;
  acc[3][CENTRE][0] = 1 << 21;

  for (int k = 0; k < words; k++) {
    int count = tap_count((k - 1) >= token_word ? taps_after : taps_before);
    if (k == 0 && init_image) {
      for (int f = 0; f < FILTERS; f++)
        for (int tap = 0; tap < NTAPS; tap++)
          for (int part = 0; part < 2; part++) acc[f][tap][part] = image[f][tap][part] * 256;
      skip = SKIP_INIT;
    } else if (skip > 0) {
      skip--;
    } else {
      int row = k - SKIP_RESET;
      int mode = mode_at(row + MODE_DELAY);
      if (mode == 1 || mode == 3) apply_update(row, mode, count);
    }
    if (k >= 1) {
      filter_word(k - 1, count);
      decide(k - 1);
    }
  }
}

/* DPI entry points */
#ifdef __cplusplus
extern "C" {
#endif

int mg_setup(int scen, int seed, int lanes_in, int upd_in, int words_in, int mu, int before, int after,
             int token, int dd_switch) {
  scenario = scen;
  lanes = lanes_in;
  syms = lanes / 2;
  upd = upd_in;
  words = words_in;
  mu_shift = mu;
  r2 = 524288;
  taps_before = before;
  taps_after = after;
  token_word = token;
  dd_word = dd_switch;
  gap_percent = 0;
  rng_state = 0x9E3779B97F4A7C15ull ^ (uint64_t)seed * 0x2545F4914F6CDD1Dull;
  if (lanes > MAX_LANES || upd > MAX_UPD) return -1;

  in_s = (int16_t *)calloc((size_t)words * 2 * lanes * 2, sizeof(int16_t));
  out_s = (int16_t *)calloc((size_t)words * 2 * syms * 2, sizeof(int16_t));
  dd_err = (int16_t *)calloc((size_t)words * 2 * upd * 2, sizeof(int16_t));

  int init_image = 0;
  if (scenario == SCEN_FILTER) {
    make_random_input();
    for (int f = 0; f < FILTERS; f++)
      for (int tap = 0; tap < NTAPS; tap++)
        for (int part = 0; part < 2; part++) image[f][tap][part] = (int32_t)(rng_next() % 3001) - 1500;
    init_image = 1;
  } else {
    make_qpsk_input();
  }
  run_model(init_image);
  return 0;
}

int mg_in(int word, int pol, int lane, int part) {
  return in_s[(((size_t)word * 2 + pol) * lanes + lane) * 2 + part];
}

int mg_out(int word, int pol, int sym, int part) { return out_at(word, pol, sym)[part]; }

int mg_dd(int word, int pol, int k, int part) { return dd_at(word, pol, k)[part]; }

int mg_image(int filter, int tap, int part) { return image[filter][tap][part]; }

int mg_tap(int filter, int tap, int part) { return (int)floor_shift(acc[filter][tap][part], 8); }

int mg_mode(int word) { return mode_at(word); }

/* constant-modulus cost over output words [first, last), in 1e-4 of R2 squared */
int mg_cma_cost(int first, int last) {
  double total = 0;
  int count = 0;
  for (int w = first; w < last; w++)
    for (int pol = 0; pol < 2; pol++)
      for (int s = 0; s < syms; s++) {
        const int16_t *z = out_at(w, pol, s);
        double p = (double)z[0] * z[0] + (double)z[1] * z[1];
        double d = (p - r2) / r2;
        total += d * d;
        count++;
      }
  return (int)lround(1e4 * total / count);
}

/* share of the output power carried by the better transmitted polarization, in 1e-4 */
int mg_separation(int out, int first, int last, int *which) {
  int symbols = words * syms + 64;
  double best = 0;
  int best_pol = -1;
  for (int pol = 0; pol < 2; pol++)
    for (int lag = -1; lag <= 1; lag++) {
      double c_re = 0, c_im = 0, pz = 0, pa = 0;
      for (int w = first; w < last; w++)
        for (int s = 0; s < syms; s++) {
          int m = w * syms + s + lag;
          if (m < 0 || m >= symbols) continue;
          const int16_t *z = out_at(w, out, s);
          double a_re = tx_sym[(pol * symbols + m) * 2], a_im = tx_sym[(pol * symbols + m) * 2 + 1];
          c_re += z[0] * a_re + z[1] * a_im;
          c_im += z[1] * a_re - z[0] * a_im;
          pz += (double)z[0] * z[0] + (double)z[1] * z[1];
          pa += a_re * a_re + a_im * a_im;
        }
      double share = (c_re * c_re + c_im * c_im) / (pz * pa);
      if (share > best) {
        best = share;
        best_pol = pol;
      }
    }
  *which = best_pol;
  return (int)lround(1e4 * best);
}

#ifdef __cplusplus
}
#endif
