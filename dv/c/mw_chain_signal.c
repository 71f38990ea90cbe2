#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CHAIN_CHIPS 1023
#define CHAIN_TICKS_PER_CHIP 80.0
#define CHAIN_TICKS_PER_MS 81840.0
#define CHAIN_TICK_RATE 81.84e6
#define CHAIN_SAMPLE_RATE 16.368e6
#define CHAIN_L1 1575.42e6
#define CHAIN_TICK_PS (1e12 / CHAIN_TICK_RATE)
#define CHAIN_MAX_KEYS 128
#define CHAIN_MAX_SEGMENTS 4096

void mw_ca_code(int prn, uint8_t *chips);
double mw_front_scale(double bandwidth_hz);
double mw_front_level(double before, double now, double after, double phase, double scale);

static char keys[CHAIN_MAX_KEYS][64];
static double values[CHAIN_MAX_KEYS];
static int key_count;

/* truth: range in ticks, quadratic in true time, and the receiver clock bias */
static uint8_t code[CHAIN_CHIPS];
static double range0, range1, range2, cable_ticks, carrier0, amplitude, sigma, threshold;
/* front end of the C channel model, 0 for sharp chips */
static double front_scale;
static uint64_t data_seed, noise_state;
static double dac_gain, free_freq;
static int dac_center;

/* bias x(T) = x + y (T - T_seg) on each segment, a new segment at every DAC change */
static double seg_tick[CHAIN_MAX_SEGMENTS], seg_bias[CHAIN_MAX_SEGMENTS], seg_freq[CHAIN_MAX_SEGMENTS];
static int seg_word[CHAIN_MAX_SEGMENTS];
static int seg_count;
static double freq_max;

static double lookup(const char *key, int *found) {
  for (int i = 0; i < key_count; i++)
    if (strcmp(keys[i], key) == 0) {
      *found = 1;
      return values[i];
    }
  *found = 0;
  return 0.0;
}

double chain_real(const char *key) {
  int found;
  double value = lookup(key, &found);
  if (!found) {
    fprintf(stderr, "scenario: no value for %s\n", key);
    exit(2);
  }
  return value;
}

long long chain_param(const char *key) { return (long long)llround(chain_real(key)); }

int chain_load(const char *path) {
  FILE *file = fopen(path, "r");
  char key[64];
  double value;
  if (!file) return -1;
  key_count = 0;
  while (key_count < CHAIN_MAX_KEYS && fscanf(file, "%63s %lf", key, &value) == 2) {
    strcpy(keys[key_count], key);
    values[key_count] = value;
    key_count++;
  }
  fclose(file);

  mw_ca_code((int)chain_param("prn"), code);
  range0 = chain_real("range0_ticks");
  range1 = chain_real("range1");
  range2 = chain_real("range2");
  cable_ticks = chain_real("cable_ps") / CHAIN_TICK_PS;
  carrier0 = chain_real("carrier0_cycles");
  sigma = 1.0;
  threshold = chain_real("quant_threshold");
  amplitude = sqrt(4.0 * sigma * sigma * pow(10.0, chain_real("cn0_dbhz") / 10.0) / CHAIN_SAMPLE_RATE);
  front_scale = mw_front_scale(chain_real("front_end_hz"));
  data_seed = (uint64_t)chain_param("data_seed");
  noise_state = (uint64_t)chain_param("noise_seed") * 0x9e3779b97f4a7c15ull + 1;
  dac_gain = chain_real("dac_gain");
  free_freq = chain_real("freq_offset");
  dac_center = (int)chain_param("osc_center");

  seg_count = 1;
  seg_tick[0] = 0.0;
  seg_bias[0] = chain_real("bias_ns") * 1e-9 * CHAIN_TICK_RATE;
  seg_freq[0] = free_freq;
  seg_word[0] = dac_center;
  freq_max = fabs(free_freq);
  return 0;
}

static int segment_of(double tick) {
  int index = seg_count - 1;
  while (index > 0 && tick <= seg_tick[index]) index--;
  return index;
}

/* the DAC output changes in the clock of this tick and holds from the next one */
void chain_dac(long long tick, int word) {
  int last = seg_count - 1;
  double at = (double)tick;
  if (seg_count >= CHAIN_MAX_SEGMENTS) return;
  seg_tick[seg_count] = at;
  seg_bias[seg_count] = seg_bias[last] + seg_freq[last] * (at - seg_tick[last]);
  seg_freq[seg_count] = free_freq + dac_gain * (double)(word - dac_center);
  seg_word[seg_count] = word;
  if (fabs(seg_freq[seg_count]) > freq_max) freq_max = fabs(seg_freq[seg_count]);
  seg_count++;
}

double chain_bias(long long tick) {
  int index = segment_of((double)tick);
  return seg_bias[index] + seg_freq[index] * ((double)tick - seg_tick[index]);
}

double chain_freq(long long tick) { return seg_freq[segment_of((double)tick)]; }

double chain_freq_max(void) { return freq_max; }

int chain_segments(void) { return seg_count; }

static double range_at(double t) { return range0 + range1 * t + range2 * t * t; }

static double range_rate_at(double t) { return range1 + 2.0 * range2 * t; }

/* delay from transmission to the receiver tick, in ticks: clock bias, cable and range */
static double delay_at(long long tick) {
  double x = chain_bias(tick);
  return x + cable_ticks + range_at((double)tick - x - cable_ticks);
}

/* transmit time in ticks of the signal seen at a receiver tick, relative to the tick */
double chain_delay(long long tick) { return delay_at(tick); }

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

static int data_sign(double period) {
  uint64_t bit = (uint64_t)(int64_t)floor(period / 20.0);
  uint64_t hash;
  if (data_seed == 0) return 1;
  hash = (bit + data_seed) * 0x9e3779b97f4a7c15ull;
  hash ^= hash >> 31;
  hash *= 0xbf58476d1ce4e5b9ull;
  hash ^= hash >> 29;
  return (hash & 1) ? -1 : 1;
}

/* code and data of a chip of a code period, counted on into the periods either side */
static double chip_level(double period, long chip) {
  if (chip < 0) return chip_level(period - 1.0, chip + CHAIN_CHIPS);
  if (chip >= CHAIN_CHIPS) return chip_level(period + 1.0, chip - CHAIN_CHIPS);
  return (1.0 - 2.0 * code[chip]) * data_sign(period);
}

/* code and data at a transmit time in ticks, through the front end */
static double level_at(double transmit) {
  double period = floor(transmit / CHAIN_TICKS_PER_MS);
  double within = transmit - period * CHAIN_TICKS_PER_MS;
  long chip = (long)floor(within / CHAIN_TICKS_PER_CHIP);
  if (chip < 0) chip = 0;
  if (chip >= CHAIN_CHIPS) chip = CHAIN_CHIPS - 1;
  if (front_scale <= 0) return chip_level(period, chip);
  return mw_front_level(chip_level(period, chip - 1), chip_level(period, chip), chip_level(period, chip + 1),
                        within / CHAIN_TICKS_PER_CHIP - (double)chip, front_scale);
}

/* quantized sample whose smp_valid clock has this tick: bit 1 sign, bit 0 magnitude */
int chain_sample(long long tick) {
  double delay = delay_at(tick);
  double if_cycles = (double)(tick % 20) / 20.0;
  double cycles = carrier0 + if_cycles - (CHAIN_L1 / CHAIN_TICK_RATE) * delay;
  double value;
  cycles -= floor(cycles);
  value = sigma * gaussian();
  value += amplitude * level_at((double)tick - delay) * cos(2.0 * M_PI * cycles);
  return ((value < 0) ? 2 : 0) | ((fabs(value) >= threshold) ? 1 : 0);
}

/* init record of a warm start at a sample tick: the code phase of that sample and the words in force */
void chain_init(long long tick, int *chip, int *fraction, long long *transmit_epoch, int *carrier_word,
                int *code_word) {
  double x = chain_bias(tick);
  double y = chain_freq(tick);
  double delay = delay_at(tick);
  double transmit = (double)tick - delay;
  double period = floor(transmit / CHAIN_TICKS_PER_MS);
  double within = (transmit - period * CHAIN_TICKS_PER_MS) / CHAIN_TICKS_PER_CHIP;
  double whole = floor(within);
  double rate = range_rate_at((double)tick - x - cable_ticks) * (1.0 - y);
  double cycles_per_tick = 0.05 - (CHAIN_L1 / CHAIN_TICK_RATE) * (y + rate);
  double chips_per_tick = (1.0 - y - rate) / CHAIN_TICKS_PER_CHIP;
  *chip = (int)whole;
  *fraction = (int)(uint32_t)floor((within - whole) * 4294967296.0);
  *transmit_epoch = ((long long)period * 81840ll) & ((1ll << 48) - 1);
  *carrier_word = (int)(uint32_t)llround(cycles_per_tick * 5.0 * 4294967296.0);
  *code_word = (int)(uint32_t)llround(chips_per_tick * 5.0 * 4294967296.0);
}

/* prediction of the range for a perfect clock around t_ref, in the register formats */
void chain_prediction(long long t_ref, long long *c0, int *c1, int *c2) {
  double t = (double)t_ref;
  *c0 = llround(range_at(t) * 4294967296.0);
  *c1 = (int)llround(range_rate_at(t) * 281474976710656.0);
  *c2 = (int)llround(range2 * 1208925819614629174706176.0);
}

#ifdef __cplusplus
}
#endif
