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
#define CHECK_DELAY 14
#define DC_DELAY 16
#define BIN_DELAY 18
#define WRITE_DELAY 13
#define QUIET 16

enum { SCEN_FILTER = 0, SCEN_CMA = 1, SCEN_DD = 2, SCEN_RDE = 3, SCEN_MODES = 4, SCEN_CENTRE = 5, SCEN_SING = 6 };
enum { EVENT_RESTART = 0, EVENT_DROP = 1, EVENT_REPEAT = 2, EVENT_DISCARD = 3 };

static int lanes, syms, upd, words;
static int scenario, mu_shift, r2, taps_before, taps_after, token_word, dd_word;
static int gap_percent;

/* settings of the newer scenarios, given before mg_setup */
static int format, sing_thresh = 4096, centre_thresh = 16, centre_en = 1, variant;
static int snr_centi_db, r2_set;
static int events[4];
static int dc_misses;

/* squared ring radii and thresholds per format, output LSB squared */
static const int32_t ring_qpsk[] = {524288};
static const int32_t ring_16[] = {131072, 655360, 1179648};
static const int32_t thr_16[] = {343151, 898381};
static const int32_t ring_64[] = {32768, 163840, 294912, 425984, 557056, 819200, 950272, 1212416, 1605632};
static const int32_t thr_64[] = {85788, 224596, 357445, 489326, 681829, 883521, 1077358, 1402132};

/* 64QAM targets (4 ring + R64 + 2) / 5 and the power from which a sample gives no error */
static const int32_t target_64[] = {216269, 321126, 425984, 530842, 635699, 845414, 950272, 1159987, 1474560};
static const int64_t cut_64 = 1736704;

/* 16QAM targets (ring + 3 R16 + 2) / 4, and past CUT16 a fixed radius error */
static const int64_t r_16 = 865075;
static const int64_t cut_16 = 1409024;
static const int64_t pull_16 = -256;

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

static int grid(void) { return format == 0 ? 512 : (format == 1 ? 256 : 128); }
static int levels(void) { return format == 0 ? 1 : (format == 1 ? 2 : 4); }

static void make_qpsk_input(void) {
  int symbols = words * syms + 64;
  int span = 10;
  double theta = (30.0 + 30.0 * rng_uniform()) * M_PI / 180.0;
  double phi_a = 2.0 * M_PI * rng_uniform();
  double phi_b = 2.0 * M_PI * rng_uniform();
  double a_re = cos(theta) * cos(phi_a), a_im = cos(theta) * sin(phi_a);
  double b_re = sin(theta) * cos(phi_b), b_im = sin(theta) * sin(phi_b);
  int k_max = levels();
  double unit = 128.0 * grid() / 512.0;
  double energy = 2.0 * (4 * k_max * k_max - 1) / 3.0;
  double noise = 128.0 * pow(10.0, -25.0 / 20.0);
  if (snr_centi_db > 0) noise = unit * sqrt(energy / 2.0) * pow(10.0, -snr_centi_db / 2000.0);

  tx_sym = (int8_t *)malloc((size_t)2 * symbols * 2);
  for (int i = 0; i < 2 * symbols * 2; i++) tx_sym[i] = (int8_t)(2 * (int)(rng_next() % (2 * k_max)) - 2 * k_max + 1);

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
        double v = unit * value[pol][part] + noise * rng_gauss();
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
  if (scenario == SCEN_RDE && word >= dd_word) return 2;
  if (scenario == SCEN_MODES) {
    if (word >= 3 * dd_word) return 1;
    if (word >= 2 * dd_word) return 3;
    if (word >= dd_word) return 2;
  }
  return 1;
}

/* no gap this close to a mode change, so the mode seen after an output word is known in words */
static int quiet_at(int word) {
  for (int w = 1; w < words; w++)
    if (mode_at(w) != mode_at(w - 1) && abs(word - w) <= QUIET) return 1;
  return 0;
}

/* the row of output word n holds a radius-directed error when the mode was 2 as it left */
static int ring_row(int word) { return mode_at(word + WRITE_DELAY) == 2; }

static int ring_index(int64_t power) {
  const int32_t *thr = format == 1 ? thr_16 : thr_64;
  int count = format == 0 ? 1 : (format == 1 ? 3 : 9);
  int index = 0;
  for (int t = 0; t + 1 < count; t++)
    if (power >= thr[t]) index = t + 1;
  return index;
}

static int64_t ring_radius(int64_t power) {
  const int32_t *ring = format == 0 ? ring_qpsk : (format == 1 ? ring_16 : ring_64);
  return ring[ring_index(power)];
}

static int64_t ring_target(int64_t power) {
  if (format == 1) return (ring_16[ring_index(power)] + 3 * r_16 + 2) / 4;
  return format == 2 ? target_64[ring_index(power)] : ring_radius(power);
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

static void error_of(int word, int mode, int ring, int pol, int k, int64_t e[2]) {
  const int16_t *z = out_at(word, pol, k);
  if (mode == 3) {
    const int16_t *d = dd_at(word, pol, k);
    e[0] = d[0];
    e[1] = d[1];
    return;
  }
  int64_t power = (int64_t)z[0] * z[0] + (int64_t)z[1] * z[1];
  if (ring && format == 2 && power >= cut_64) {
    e[0] = 0;
    e[1] = 0;
    return;
  }
  int64_t rho = ring ? ring_target(power) : r2;
  int64_t radius = round_sat(rho - power, 8, 16);
  if (ring && format == 1 && power >= cut_16) radius = pull_16;
  e[0] = round_sat(z[0] * radius, 10, 16);
  e[1] = round_sat(z[1] * radius, 10, 16);
}

static void apply_update(int row, int mode, int count) {
  int reach = count / 2;
  int64_t err[2][MAX_UPD][2];
  for (int pol = 0; pol < 2; pol++)
    for (int k = 0; k < upd; k++) error_of(row, mode, ring_row(row), pol, k, err[pol][k]);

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
        int g = grid(), k_max = levels();
        int64_t level = floor_shift(z[part], __builtin_ctz(2 * g));
        if (level < -k_max) level = -k_max;
        if (level > k_max - 1) level = k_max - 1;
        d[part] = (int16_t)round_sat((2 * level + 1) * g - z[part], 0, 12);
      }
    }
}

/* tap checks on the taps held before word m */
static uint8_t *late_of, *early_of, *singular_of;

/* highest bit of the magnitudes of a row of four parts, 0 for a row of zeros and -1s */
static int row_lead(const int64_t *parts[4]) {
  int64_t any = 0;
  for (int i = 0; i < 4; i++) any |= *parts[i] < 0 ? -*parts[i] - 1 : *parts[i];
  int lead = 0;
  for (int bit = 0; bit < 62; bit++)
    if (any >> bit & 1) lead = bit;
  return lead;
}

/* weights of the bin at +1/8, RE and IM, as the MIMO page gives them (the odd sum carries sqrt(2)) */
#define BINS 3
static const int bin_weight[NTAPS][2] = {
    {1, -1}, {0, -1}, {-1, -1}, {-1, 0}, {-1, 1}, {0, 1}, {1, 1}, {1, 0},
    {1, -1}, {0, -1}, {-1, -1}, {-1, 0}, {-1, 1}, {0, 1}, {1, 1},
};

static void check_taps(int m) {
  int64_t h[FILTERS][NTAPS][2];
  for (int f = 0; f < FILTERS; f++)
    for (int tap = 0; tap < NTAPS; tap++)
      for (int part = 0; part < 2; part++) h[f][tap][part] = floor_shift(acc[f][tap][part], 8);

  int64_t total = 0, moment = 0;
  for (int tap = 0; tap < NTAPS; tap++) {
    int64_t e = h[0][tap][0] * h[0][tap][0] + h[0][tap][1] * h[0][tap][1] + h[3][tap][0] * h[3][tap][0] +
                h[3][tap][1] * h[3][tap][1];
    e >>= 16;
    total += e;
    moment += (tap - CENTRE) * e;
  }
  late_of[m] = 8 * moment > centre_thresh * total;
  early_of[m] = -8 * moment > centre_thresh * total;

  /* the response at DC and at +1/8 and -1/8 of the sample rate at full width */
  int64_t resp[BINS][FILTERS][2];
  for (int f = 0; f < FILTERS; f++) {
    int64_t sum[2] = {0, 0};
    for (int tap = 0; tap < NTAPS; tap++)
      for (int part = 0; part < 2; part++) sum[part] += h[f][tap][part];
    for (int part = 0; part < 2; part++) resp[0][f][part] = sum[part];

    for (int bin = 1; bin < BINS; bin++) {
      int conj = bin == 2 ? -1 : 1;
      int64_t e_sum[2] = {0, 0}, o_sum[2] = {0, 0};
      for (int tap = 0; tap < NTAPS; tap++) {
        int64_t w_re = bin_weight[tap][0], w_im = conj * bin_weight[tap][1];
        int64_t *into = (tap % 2) ? e_sum : o_sum;
        into[0] += h[f][tap][0] * w_re - h[f][tap][1] * w_im;
        into[1] += h[f][tap][0] * w_im + h[f][tap][1] * w_re;
      }
      for (int part = 0; part < 2; part++) resp[bin][f][part] = e_sum[part] + floor_shift(o_sum[part] * 23170, 15);
    }
  }

  singular_of[m] = 0;
  for (int bin = 0; bin < BINS; bin++) {
    /* each row scaled to a top magnitude bit of 13, which does not change the test */
    int64_t s[FILTERS][2];
    for (int row = 0; row < 2; row++) {
      const int64_t *parts[4] = {&resp[bin][2 * row][0], &resp[bin][2 * row][1], &resp[bin][2 * row + 1][0],
                                 &resp[bin][2 * row + 1][1]};
      int lead = row_lead(parts);
      for (int f = 2 * row; f < 2 * row + 2; f++)
        for (int part = 0; part < 2; part++)
          s[f][part] = lead <= 13 ? resp[bin][f][part] * ((int64_t)1 << (13 - lead))
                                  : floor_shift(resp[bin][f][part], lead - 13);
    }
    int64_t det_re = s[0][0] * s[3][0] - s[0][1] * s[3][1] - (s[1][0] * s[2][0] - s[1][1] * s[2][1]);
    int64_t det_im = s[0][0] * s[3][1] + s[0][1] * s[3][0] - (s[1][0] * s[2][1] + s[1][1] * s[2][0]);
    int64_t p_x = s[0][0] * s[0][0] + s[0][1] * s[0][1] + s[1][0] * s[1][0] + s[1][1] * s[1][1];
    int64_t p_y = s[2][0] * s[2][0] + s[2][1] * s[2][1] + s[3][0] * s[3][0] + s[3][1] * s[3][1];
    int64_t d_re = floor_shift(det_re, 15), d_im = floor_shift(det_im, 15);
    int64_t q_x = p_x >> 15, q_y = p_y >> 15;
    int64_t n = d_re * d_re + d_im * d_im;
    int64_t q = (q_x * q_y) >> 14;
    if (q > 65535) q = 65535;
    if (4 * n < (int64_t)sing_thresh * q) singular_of[m] |= 1 << bin;
  }
}

static void restart_y_row(void) {
  for (int tap = 0; tap < NTAPS; tap++) {
    acc[2][tap][0] = -acc[1][NTAPS - 1 - tap][0];
    acc[2][tap][1] = acc[1][NTAPS - 1 - tap][1];
    acc[3][tap][0] = acc[0][NTAPS - 1 - tap][0];
    acc[3][tap][1] = -acc[0][NTAPS - 1 - tap][1];
  }
}

static void shift_taps(int step) {
  for (int f = 0; f < FILTERS; f++) {
    int32_t old[NTAPS][2];
    memcpy(old, acc[f], sizeof(old));
    for (int tap = 0; tap < NTAPS; tap++) {
      int from = tap + step;
      for (int part = 0; part < 2; part++) acc[f][tap][part] = (from >= 0 && from < NTAPS) ? old[from][part] : 0;
    }
  }
}

static void run_model(int init_image) {
  int skip = SKIP_RESET;
  memset(acc, 0, sizeof(acc));
  memset(events, 0, sizeof(events));
  dc_misses = 0;
  acc[0][CENTRE][0] = 1 << 21;
  acc[3][CENTRE][0] = 1 << 21;

  for (int k = 0; k < words; k++) {
    int count = tap_count((k - 1) >= token_word ? taps_after : taps_before);
    check_taps(k);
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
      int checked = k - CHECK_DELAY;
      int centring = centre_en && (mode == 1 || mode == 2);
      int dc_singular = singular_of[k - DC_DELAY] & 1;
      int off_dc_singular = (singular_of[k - BIN_DELAY] & 6) != 0;
      if ((dc_singular || off_dc_singular) && mode == 1) {
        restart_y_row();
        events[EVENT_RESTART]++;
        if (!dc_singular) dc_misses++;
        skip = SKIP_INIT;
      } else if (centring && late_of[checked]) {
        shift_taps(2);
        events[EVENT_DROP]++;
        skip = SKIP_INIT;
      } else if (centring && early_of[checked]) {
        shift_taps(-2);
        events[EVENT_REPEAT]++;
        skip = SKIP_INIT;
      } else if ((mode == 1 && !ring_row(row)) || (mode == 2 && ring_row(row)) || mode == 3) {
        apply_update(row, mode, count);
      } else if (mode == 1 || mode == 2) {
        events[EVENT_DISCARD]++;
      }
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
  r2 = format == 0 ? 524288 : (format == 1 ? 865075 : 950272);
  if (r2_set > 0) r2 = r2_set;
  taps_before = before;
  taps_after = after;
  token_word = token;
  dd_word = dd_switch;
  gap_percent = 0;
  rng_state = 0x9E3779B97F4A7C15ull ^ (uint64_t)seed * 0x2545F4914F6CDD1Dull;
  if (lanes > MAX_LANES || upd > MAX_UPD) return -1;

  late_of = (uint8_t *)calloc((size_t)words, 1);
  early_of = (uint8_t *)calloc((size_t)words, 1);
  singular_of = (uint8_t *)calloc((size_t)words, 1);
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
  if (scenario == SCEN_CENTRE || scenario == SCEN_SING) {
    memset(image, 0, sizeof(image));
    if (scenario == SCEN_CENTRE) {
      image[0][CENTRE + 4 * variant][0] = 8192;
      image[3][CENTRE + 4 * variant][0] = 8192;
    } else if (variant == 2) {
      /* Y one symbol late on X, with a boxcar on YY that has no response at +-1/8 of the sample rate */
      image[0][CENTRE][0] = 8192;
      image[2][CENTRE + 2][0] = 8192;
      for (int tap = 0; tap < 8; tap++) image[3][tap][0] = 1024;
    } else if (variant == 3) {
      /* separating, Y one symbol late */
      image[0][CENTRE][0] = 8192;
      image[3][CENTRE + 2][0] = 8192;
    } else {
      image[0][CENTRE][0] = 8192;
      image[2][CENTRE + 2 * variant][0] = 8192;
    }
    init_image = 1;
  }
  run_model(init_image);
  return 0;
}

int mg_config(int format_in, int sing, int thresh, int enable, int variant_in) {
  format = format_in;
  sing_thresh = sing;
  centre_thresh = thresh;
  centre_en = enable;
  variant = variant_in;
  return (format < 0 || format > 2) ? -1 : 0;
}

/* noise of the stimulus as Es/N0 per sample in 0.01 dB (0 keeps the fixed level) and a CMA radius (0 keeps the format's) */
int mg_stimulus(int snr, int radius) {
  snr_centi_db = snr;
  r2_set = radius;
  return (snr < 0 || radius < 0 || radius >= (1 << 20)) ? -1 : 0;
}

int mg_r2(void) { return r2; }

int mg_uses_image(void) { return scenario == SCEN_FILTER || scenario == SCEN_CENTRE || scenario == SCEN_SING; }

int mg_quiet(int word) { return quiet_at(word); }

int mg_events(int kind) { return events[kind]; }

/* restarts taken on the bins at +1/8 or -1/8 while the DC bin was not singular */
int mg_dc_misses(void) { return dc_misses; }

/* mean squared distance of |z|^2 to the nearest ring over output words [first, last), in 1e-4 of R2 squared */
int mg_ring_cost(int first, int last) {
  double total = 0;
  int count = 0;
  for (int w = first; w < last; w++)
    for (int pol = 0; pol < 2; pol++)
      for (int s = 0; s < syms; s++) {
        const int16_t *z = out_at(w, pol, s);
        int64_t p = (int64_t)z[0] * z[0] + (int64_t)z[1] * z[1];
        double d = (double)(p - ring_radius(p)) / r2;
        total += d * d;
        count++;
      }
  return (int)lround(1e4 * total / count);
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

/* signal gain of output out against its own sent polarization in 1e-4 of the nominal grid, with the SNR in 0.01 dB */
int mg_scale(int out, int first, int last, int *snr) {
  int symbols = words * syms + 64;
  int pol;
  double best = -1, best_gain = 0, best_snr = 0;
  mg_separation(out, first, last, &pol);
  if (pol < 0) return -1;
  for (int lag = -1; lag <= 1; lag++) {
    double c_re = 0, c_im = 0, pa = 0, pz = 0;
    int count = 0;
    for (int w = first; w < last; w++)
      for (int s = 0; s < syms; s++) {
        int m = w * syms + s + lag;
        if (m < 0 || m >= symbols) continue;
        const int16_t *z = out_at(w, out, s);
        double a_re = grid() * tx_sym[(pol * symbols + m) * 2], a_im = grid() * tx_sym[(pol * symbols + m) * 2 + 1];
        c_re += z[0] * a_re + z[1] * a_im;
        c_im += z[1] * a_re - z[0] * a_im;
        pa += a_re * a_re + a_im * a_im;
        pz += (double)z[0] * z[0] + (double)z[1] * z[1];
        count++;
      }
    if (count == 0 || pa == 0) continue;
    double gain2 = (c_re * c_re + c_im * c_im) / (pa * pa);
    double signal = gain2 * pa;
    double error = pz - signal;
    if (signal > best) {
      best = signal;
      best_gain = sqrt(gain2);
      best_snr = error > 0 ? 10.0 * log10(signal / error) : 99.0;
    }
  }
  *snr = (int)lround(100.0 * best_snr);
  return (int)lround(1e4 * best_gain);
}

#ifdef __cplusplus
}
#endif
