#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MULTI_CHIPS 1023
#define MULTI_TICKS_PER_CHIP 80.0
#define MULTI_TICKS_PER_MS 81840.0
#define MULTI_TICK_RATE 81.84e6
#define MULTI_SAMPLE_RATE 16.368e6
#define MULTI_L1 1575.42e6
#define MULTI_TICK_PS (1e12 / MULTI_TICK_RATE)
#define MULTI_MAX_KEYS 512
#define MULTI_MAX_SATS 16
#define MULTI_MAX_SEGMENTS 4096
#define MULTI_NCH 12

void mw_ca_code(int prn, uint8_t *chips);
double mw_front_scale(double bandwidth_hz);
double mw_front_level(double before, double now, double after, double phase, double scale);
long long chain_rho(long long c0, int c1, int c2, long long t_ref, long long ts);
void mw_bank_reset(void);
void mw_bank_code_write(int address, int data);
void mw_bank_enable(int mask);
void mw_bank_update(int ch, int gen, int carr, int code);
void mw_bank_txc(int ch, int gen, int ticks);
void mw_bank_start(int ch, int carr, int code, int chip, int frac, long long tx, long long start_tick,
                   int handover);
void mw_bank_aid(int carr, int code, int rem);
void mw_bank_ack(int ch);
int mw_bank_clock(int valid, int data, long long tick_in, int epoch);
void mw_bank_event(int index, int *kind, int *ch, long long *v0, long long *v1, long long *v2,
                   long long *v3, long long *v4, long long *v5, long long *v6, long long *v7);

static char keys[MULTI_MAX_KEYS][64];
static double values[MULTI_MAX_KEYS];
static int key_count;

/* truth of every satellite: range in ticks, quadratic in true time */
typedef struct {
  uint8_t code[MULTI_CHIPS];
  double range0, range1, range2, carrier0, amplitude;
  uint64_t data_seed;
  double off_tick, on_tick;
} satellite_t;

static satellite_t sats[MULTI_MAX_SATS];
static int sat_count;
static double cable_ticks, sigma, threshold;
/* front end of the C channel model, 0 for sharp chips */
static double front_scale;
static uint64_t noise_state;
static double dac_gain, free_freq, aging;
static int dac_center;

/* bias x(T) = x + y (T - T_seg) + a (T - T_seg)^2 / 2 on each segment, with the aging a per tick,
   and a new segment at every DAC change */
static double seg_tick[MULTI_MAX_SEGMENTS], seg_bias[MULTI_MAX_SEGMENTS], seg_freq[MULTI_MAX_SEGMENTS];
static int seg_count;
static double freq_max;

/* dumps of the bank model per channel */
static int dump_count[MULTI_NCH];

static double lookup(const char *key, int *found) {
  for (int i = 0; i < key_count; i++)
    if (strcmp(keys[i], key) == 0) {
      *found = 1;
      return values[i];
    }
  *found = 0;
  return 0.0;
}

double multi_real(const char *key) {
  int found;
  double value = lookup(key, &found);
  if (!found) {
    fprintf(stderr, "scenario: no value for %s\n", key);
    exit(2);
  }
  return value;
}

long long multi_param(const char *key) { return (long long)llround(multi_real(key)); }

static double sat_real(int sat, const char *name) {
  char key[64];
  snprintf(key, sizeof(key), "sat%d_%s", sat, name);
  return multi_real(key);
}

double multi_sat_real(int sat, const char *name) { return sat_real(sat, name); }

long long multi_sat_param(int sat, const char *name) { return (long long)llround(sat_real(sat, name)); }

int multi_load(const char *path) {
  FILE *file = fopen(path, "r");
  char key[64];
  double value;
  int found;
  if (!file) return -1;
  key_count = 0;
  while (key_count < MULTI_MAX_KEYS && fscanf(file, "%63s %lf", key, &value) == 2) {
    strcpy(keys[key_count], key);
    values[key_count] = value;
    key_count++;
  }
  fclose(file);

  sigma = 1.0;
  threshold = multi_real("quant_threshold");
  front_scale = mw_front_scale(multi_real("front_end_hz"));
  noise_state = (uint64_t)multi_param("noise_seed") * 0x9e3779b97f4a7c15ull + 1;
  cable_ticks = multi_real("cable_ps") / MULTI_TICK_PS;
  sat_count = (int)multi_param("sats");
  if (sat_count > MULTI_MAX_SATS) return -1;
  for (int i = 0; i < sat_count; i++) {
    satellite_t *s = &sats[i];
    mw_ca_code((int)llround(sat_real(i, "prn")), s->code);
    s->range0 = sat_real(i, "range0_ticks");
    s->range1 = sat_real(i, "range1");
    s->range2 = sat_real(i, "range2");
    s->carrier0 = sat_real(i, "carrier0_cycles");
    s->amplitude = sqrt(4.0 * sigma * sigma * pow(10.0, sat_real(i, "cn0_dbhz") / 10.0) / MULTI_SAMPLE_RATE);
    s->data_seed = (uint64_t)llround(sat_real(i, "data_seed"));
    s->off_tick = -1.0;
    s->on_tick = -1.0;
  }

  dac_gain = multi_real("dac_gain");
  free_freq = multi_real("freq_offset");
  aging = lookup("aging", &found) / MULTI_TICK_RATE;
  dac_center = (int)multi_param("osc_center");
  seg_count = 1;
  seg_tick[0] = 0.0;
  seg_bias[0] = multi_real("bias_ns") * 1e-9 * MULTI_TICK_RATE;
  seg_freq[0] = free_freq;
  freq_max = fabs(free_freq);
  memset(dump_count, 0, sizeof(dump_count));
  return 0;
}

static int segment_of(double tick) {
  int index = seg_count - 1;
  while (index > 0 && tick <= seg_tick[index]) index--;
  return index;
}

/* the DAC output changes in the clock of this tick and holds from the next one */
void multi_dac(long long tick, int word) {
  int last = seg_count - 1;
  double at = (double)tick;
  double span = at - seg_tick[last];
  double end_freq = seg_freq[last] + aging * span;
  if (seg_count >= MULTI_MAX_SEGMENTS) return;
  if (fabs(end_freq) > freq_max) freq_max = fabs(end_freq);
  seg_tick[seg_count] = at;
  seg_bias[seg_count] = seg_bias[last] + seg_freq[last] * span + 0.5 * aging * span * span;
  seg_freq[seg_count] = free_freq + aging * at + dac_gain * (double)(word - dac_center);
  if (fabs(seg_freq[seg_count]) > freq_max) freq_max = fabs(seg_freq[seg_count]);
  seg_count++;
}

double multi_bias(long long tick) {
  int index = segment_of((double)tick);
  double span = (double)tick - seg_tick[index];
  return seg_bias[index] + seg_freq[index] * span + 0.5 * aging * span * span;
}

static double multi_freq(long long tick) {
  int index = segment_of((double)tick);
  return seg_freq[index] + aging * ((double)tick - seg_tick[index]);
}

double multi_freq_max(void) { return freq_max; }

static double range_at(const satellite_t *s, double t) { return s->range0 + s->range1 * t + s->range2 * t * t; }

static double range_rate_at(const satellite_t *s, double t) { return s->range1 + 2.0 * s->range2 * t; }

/* delay from transmission to the receiver tick, in ticks: clock bias, cable and range */
double multi_delay(int sat, long long tick) {
  double x = multi_bias(tick);
  return x + cable_ticks + range_at(&sats[sat], (double)tick - x - cable_ticks);
}

/* the signal of a satellite is absent from this tick on */
void multi_fade(int sat, long long tick) {
  sats[sat].off_tick = (double)tick;
  sats[sat].on_tick = -1.0;
}

/* the signal of a satellite is absent from the first tick up to the second */
void multi_gap(int sat, long long from, long long to) {
  sats[sat].off_tick = (double)from;
  sats[sat].on_tick = (double)to;
}

static double uniform(void) {
  noise_state ^= noise_state << 13;
  noise_state ^= noise_state >> 7;
  noise_state ^= noise_state << 17;
  return ((double)(noise_state >> 11) + 0.5) / 9007199254740992.0;
}

static double gaussian(void) {
  double u = uniform(), v = uniform();
  return sqrt(-2.0 * log(u)) * cos(2.0 * M_PI * v);
}

static int data_sign(const satellite_t *s, double period) {
  uint64_t bit = (uint64_t)(int64_t)floor(period / 20.0);
  uint64_t hash;
  if (s->data_seed == 0) return 1;
  hash = (bit + s->data_seed) * 0x9e3779b97f4a7c15ull;
  hash ^= hash >> 31;
  hash *= 0xbf58476d1ce4e5b9ull;
  hash ^= hash >> 29;
  return (hash & 1) ? -1 : 1;
}

/* code and data of a chip of a code period, counted on into the periods either side */
static double chip_level(const satellite_t *s, double period, long chip) {
  if (chip < 0) return chip_level(s, period - 1.0, chip + MULTI_CHIPS);
  if (chip >= MULTI_CHIPS) return chip_level(s, period + 1.0, chip - MULTI_CHIPS);
  return (1.0 - 2.0 * s->code[chip]) * data_sign(s, period);
}

/* code and data of a satellite at a transmit time in ticks, through the front end */
static double level_at(const satellite_t *s, double transmit) {
  double period = floor(transmit / MULTI_TICKS_PER_MS);
  double within = transmit - period * MULTI_TICKS_PER_MS;
  long chip = (long)floor(within / MULTI_TICKS_PER_CHIP);
  if (chip < 0) chip = 0;
  if (chip >= MULTI_CHIPS) chip = MULTI_CHIPS - 1;
  if (front_scale <= 0) return chip_level(s, period, chip);
  return mw_front_level(chip_level(s, period, chip - 1), chip_level(s, period, chip),
                        chip_level(s, period, chip + 1), within / MULTI_TICKS_PER_CHIP - (double)chip, front_scale);
}

/* quantized sample whose smp_valid clock has this tick: bit 1 sign, bit 0 magnitude */
int multi_sample(long long tick) {
  double x = multi_bias(tick);
  double if_cycles = (double)(tick % 20) / 20.0;
  double value = sigma * gaussian();
  for (int i = 0; i < sat_count; i++) {
    const satellite_t *s = &sats[i];
    double delay, cycles;
    if (s->off_tick >= 0.0 && (double)tick >= s->off_tick && (s->on_tick < 0.0 || (double)tick < s->on_tick))
      continue;
    delay = x + cable_ticks + range_at(s, (double)tick - x - cable_ticks);
    cycles = s->carrier0 + if_cycles - (MULTI_L1 / MULTI_TICK_RATE) * delay;
    cycles -= floor(cycles);
    value += s->amplitude * level_at(s, (double)tick - delay) * cos(2.0 * M_PI * cycles);
  }
  return ((value < 0) ? 2 : 0) | ((fabs(value) >= threshold) ? 1 : 0);
}

/* init record of a warm start at a sample tick: the code phase of that sample and the words in force */
void multi_init(int sat, long long tick, int *chip, int *fraction, long long *transmit_epoch, int *carrier_word,
                int *code_word) {
  const satellite_t *s = &sats[sat];
  double x = multi_bias(tick);
  double y = multi_freq(tick);
  double delay = multi_delay(sat, tick);
  double transmit = (double)tick - delay;
  double period = floor(transmit / MULTI_TICKS_PER_MS);
  double within = (transmit - period * MULTI_TICKS_PER_MS) / MULTI_TICKS_PER_CHIP;
  double whole = floor(within);
  double rate = range_rate_at(s, (double)tick - x - cable_ticks) * (1.0 - y);
  double cycles_per_tick = 0.05 - (MULTI_L1 / MULTI_TICK_RATE) * (y + rate);
  double chips_per_tick = (1.0 - y - rate) / MULTI_TICKS_PER_CHIP;
  *chip = (int)whole;
  *fraction = (int)(uint32_t)floor((within - whole) * 4294967296.0);
  *transmit_epoch = ((long long)period * 81840ll) & ((1ll << 48) - 1);
  *carrier_word = (int)(uint32_t)llround(cycles_per_tick * 5.0 * 4294967296.0);
  *code_word = (int)(uint32_t)llround(chips_per_tick * 5.0 * 4294967296.0);
}

/* carrier and code NCO words that follow a satellite's signal at a tick, unrounded */
void multi_rates(int sat, long long tick, double *carrier_word, double *code_word) {
  const satellite_t *s = &sats[sat];
  double x = multi_bias(tick);
  double y = multi_freq(tick);
  double rate = range_rate_at(s, (double)tick - x - cable_ticks) * (1.0 - y);
  *carrier_word = (0.05 - (MULTI_L1 / MULTI_TICK_RATE) * (y + rate)) * 5.0 * 4294967296.0;
  *code_word = (1.0 - y - rate) / MULTI_TICKS_PER_CHIP * 5.0 * 4294967296.0;
}

/* prediction of a satellite's range for a perfect clock around t_ref, in the register formats */
void multi_prediction(int sat, long long t_ref, long long *c0, int *c1, int *c2) {
  const satellite_t *s = &sats[sat];
  double t = (double)t_ref;
  *c0 = llround(range_at(s, t) * 4294967296.0);
  *c1 = (int)llround(range_rate_at(s, t) * 281474976710656.0);
  *c2 = (int)llround(s->range2 * 1208925819614629174706176.0);
}

/* true residual at the epoch tick, ticks: true pseudorange minus the quantized prediction */
double multi_true_residual(int sat, long long c0, int c1, int c2, long long t_ref, long long ts) {
  long long rho = chain_rho(c0, c1, c2, t_ref, ts);
  double whole = (double)(rho >> 32);
  double part = (double)(rho & 0xffffffffll) / 4294967296.0;
  return multi_delay(sat, ts) - (whole + part);
}

/* one clock of the bank model with the inputs the bank sees in that clock */
int multi_bank_clock(int valid, int data, long long tick, int epoch, int enable, int start_valid, int start_ch,
                     int start_carr, int start_code, int start_chip, int start_frac, long long start_tx,
                     long long start_tick, int ho_valid, int ho_ch, int ho_carr, int ho_code, int ho_chip,
                     int ho_frac, long long ho_tx, long long ho_tick, int txc_valid, int txc_ch, int txc_gen,
                     int txc_ticks, int aid_valid, int carr_aid, int code_aid, int code_aid_rem, int wr_valid,
                     int wr_addr, int wr_data, int upd_valid, int upd_ch, int upd_gen, int upd_carr,
                     int upd_code, int ack_valid, int ack_ch) {
  int count;
  mw_bank_enable(enable);
  if (start_valid)
    mw_bank_start(start_ch, start_carr, start_code, start_chip, start_frac, start_tx, start_tick, 0);
  if (ho_valid) mw_bank_start(ho_ch, ho_carr, ho_code, ho_chip, ho_frac, ho_tx, ho_tick, 1);
  if (txc_valid) mw_bank_txc(txc_ch, txc_gen, txc_ticks);
  if (aid_valid) mw_bank_aid(carr_aid, code_aid, code_aid_rem);
  if (wr_valid) mw_bank_code_write(wr_addr, wr_data);
  if (upd_valid) mw_bank_update(upd_ch, upd_gen, upd_carr, upd_code);
  if (ack_valid) mw_bank_ack(ack_ch);
  count = mw_bank_clock(valid, data, tick, epoch);
  for (int i = 0; i < count; i++) {
    int kind, ch;
    long long v[8];
    mw_bank_event(i, &kind, &ch, &v[0], &v[1], &v[2], &v[3], &v[4], &v[5], &v[6], &v[7]);
    /* kind 0 is a dump */
    if (kind == 0 && ch >= 0 && ch < MULTI_NCH) dump_count[ch]++;
  }
  return count;
}

/* clocks with no sample and no input strobe, on consecutive ticks */
void multi_bank_idle(long long first_tick, int count) {
  for (int i = 0; i < count; i++) mw_bank_clock(0, 0, first_tick + i, 0);
}

int multi_dump_count(int ch) { return dump_count[ch]; }

#ifdef __cplusplus
}
#endif
