#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef __int128 wide_t;

#define DRIFT_MAX ((((wide_t)1) << 52) - 1)
#define RATE_IN_MAX ((((wide_t)1) << 47) - 1)
#define BSS_MAX ((((wide_t)1) << 47) - 1)

typedef struct {
  int steer, kp, ki, avg_shift, rate_shift, drift_shift;
} disc_set_t;

static struct {
  int center, low, high, hold_n;
  disc_set_t active, waiting;
  int has_waiting;
  wide_t preset;
  int preset_armed;
  wide_t integ, drift, b_last, b_avg, rate;
  int holdover, prev_valid, prev_period, miss, autohold, seen_valid;
  uint32_t kp_eff;
  wide_t rest;
  wide_t integ_ref;
  int ref_set;
  int kp_ref, ki_ref, period_ref;
  wide_t toffs_last;
  int sat_hi, sat_lo;
} d;

static wide_t round_shift(wide_t value, int shift) {
  wide_t half;
  if (shift <= 0) return value;
  half = (wide_t)1 << (shift - 1);
  if (value >= 0) return (value + half) >> shift;
  return -((-value + half) >> shift);
}

static wide_t clamp(wide_t value, wide_t low, wide_t high) {
  if (value > high) return high;
  if (value < low) return low;
  return value;
}

static wide_t sat64(wide_t value) {
  wide_t high = ((wide_t)1 << 63) - 1;
  return clamp(value, -high - 1, high);
}

static void gain_fields(int word, int *exponent, wide_t *mantissa) {
  uint32_t bits = (uint32_t)word;
  *exponent = (int)(bits >> 27);
  *mantissa = (int32_t)(bits << 5) >> 5;
}

static wide_t gmul(int word, wide_t value) {
  int exponent;
  wide_t mantissa;
  gain_fields(word, &exponent, &mantissa);
  return sat64(round_shift(mantissa * value, exponent + 8));
}

static wide_t rate_of(wide_t delta, int period) {
  wide_t magnitude = (delta < 0 ? -delta : delta);
  wide_t quotient, remainder;
  if (magnitude > RATE_IN_MAX) magnitude = RATE_IN_MAX;
  magnitude <<= 16;
  quotient = magnitude / period;
  remainder = magnitude - quotient * period;
  if (2 * remainder >= period) quotient += 1;
  return delta < 0 ? -quotient : quotient;
}

static wide_t filt(wide_t value, wide_t target, int shift) { return value + round_shift(target - value, shift); }

static wide_t steady_bias(wide_t drift, int period, int ki_word) {
  int exponent;
  wide_t mantissa, product, magnitude, quotient;
  gain_fields(ki_word, &exponent, &mantissa);
  if (mantissa == 0) return 0;
  product = drift * period;
  magnitude = product < 0 ? -product : product;
  quotient = (magnitude << exponent) / (mantissa < 0 ? -mantissa : mantissa);
  magnitude = (quotient + 128) >> 8;
  if (magnitude > BSS_MAX) magnitude = BSS_MAX;
  return ((product < 0) != (mantissa < 0)) ? -magnitude : magnitude;
}

static wide_t bound(wide_t value) {
  wide_t high = (wide_t)(d.high - d.center) << 32;
  wide_t low = (wide_t)(d.low - d.center) << 32;
  if (value > high) return high;
  if (value < low) return low;
  return value;
}

static void set_reference(int period) {
  d.integ_ref = d.integ;
  d.ref_set = 1;
  d.kp_ref = d.active.kp;
  d.ki_ref = d.active.ki;
  d.period_ref = period;
}

void disc_model_reset(int center, int low, int high, int hold_n) {
  disc_set_t zero = {0, 0, 0, 0, 0, 0};
  d.center = center;
  d.low = low;
  d.high = high;
  d.hold_n = hold_n;
  d.active = zero;
  d.waiting = zero;
  d.has_waiting = 0;
  d.preset = 0;
  d.preset_armed = 0;
  d.integ = d.drift = d.b_last = d.b_avg = d.rate = 0;
  d.holdover = d.prev_valid = d.prev_period = d.miss = d.autohold = d.seen_valid = 0;
  d.kp_eff = 0;
  d.rest = 0;
  d.integ_ref = 0;
  d.ref_set = 0;
  d.kp_ref = d.ki_ref = d.period_ref = 0;
  d.toffs_last = 0;
  d.sat_hi = d.sat_lo = 0;
}

/* shadow values copied at an edge, active from the next processing; filter as the FILTER register */
void disc_model_edge(int steer, int kp, int ki, int filter, int preset_arm, long long preset) {
  d.waiting.steer = steer & 3;
  d.waiting.kp = kp;
  d.waiting.ki = ki;
  d.waiting.avg_shift = filter & 31;
  d.waiting.rate_shift = (filter >> 8) & 31;
  d.waiting.drift_shift = (filter >> 16) & 31;
  d.has_waiting = 1;
  if (preset_arm) {
    d.preset = preset;
    d.preset_armed = 1;
  }
}

/* one epoch processing without time steps; returns 1 when a DAC word is sent. flags: bit 0 sat_evt, bit 1 holdover_evt,
   bit 2 holdover state after the processing */
int disc_model_solve(int valid, long long bias, int period, long long toffs, int *word_out, int *flags) {
  wide_t b = bias, inc = 0, pterm = 0, integ1, word;
  uint32_t kp_eff;
  int hold, measure_only, same_period, run = 0, holdover_evt = 0, sat_evt = 0;

  /* waiting values */
  if (d.has_waiting) {
    d.active = d.waiting;
    d.has_waiting = 0;
  }

  /* automatic holdover */
  if (d.active.steer == 0) {
    if (valid) {
      d.miss = 0;
      d.autohold = 0;
    } else {
      if (d.miss < 65535) d.miss++;
      if (d.hold_n != 0 && d.miss >= d.hold_n && !d.autohold) {
        d.autohold = 1;
        holdover_evt = 1;
      }
    }
  } else {
    d.miss = 0;
    d.autohold = 0;
  }
  hold = d.active.steer == 1 || d.autohold;
  measure_only = d.active.steer >= 2;

  /* gain transition */
  kp_eff = (hold || measure_only) ? 0 : (uint32_t)d.active.kp;
  if (hold && !d.holdover) {
    wide_t steady = steady_bias(d.drift, d.period_ref, d.ki_ref);
    d.integ = bound(d.integ_ref + gmul(d.kp_ref, steady));
  } else if (kp_eff != d.kp_eff) {
    d.integ = bound(d.integ + gmul((int)d.kp_eff, d.b_last) - gmul((int)kp_eff, d.b_last));
  }

  /* preset and drift rest */
  if (d.preset_armed) {
    d.integ = bound(d.preset);
    set_reference(period);
  }
  if (kp_eff != d.kp_eff || d.preset_armed || (valid && (wide_t)toffs != d.toffs_last))
    d.rest = (wide_t)1 << d.active.drift_shift;
  d.preset_armed = 0;
  if (valid) d.toffs_last = toffs;

  /* measurement */
  same_period = d.prev_valid && period == d.prev_period;
  if (valid) {
    if (same_period) d.rate = filt(d.rate, rate_of(b - d.b_last, period), d.active.rate_shift);
    if (d.seen_valid)
      d.b_avg = filt(d.b_avg, b, d.active.avg_shift);
    else {
      d.b_avg = b;
      d.seen_valid = 1;
    }
  }

  /* loop */
  if (!hold && !measure_only && valid) {
    inc = gmul(d.active.ki, b);
    pterm = gmul(d.active.kp, b);
    run = 1;
  } else if (hold) {
    inc = round_shift(d.drift * period, 16);
    pterm = 0;
    run = 1;
  }
  if (run) {
    integ1 = bound(d.integ + inc);
    word = d.center + round_shift(sat64(pterm + integ1), 32);
    if ((word > d.high && inc > 0) || (word < d.low && inc < 0)) {
      integ1 = d.integ;
      word = d.center + round_shift(sat64(pterm + integ1), 32);
    }
    if (!hold && same_period && d.rest == 0)
      d.drift = clamp(filt(d.drift, rate_of(integ1 - d.integ, period), d.active.drift_shift), -DRIFT_MAX, DRIFT_MAX);
    d.integ = integ1;

    /* dac word */
    d.sat_hi = word > d.high;
    d.sat_lo = !d.sat_hi && word < d.low;
    if (d.sat_hi) word = d.high;
    if (d.sat_lo) word = d.low;
    sat_evt = d.sat_hi || d.sat_lo;
    *word_out = (int)word;
  }

  /* reference integrator */
  if (run && !hold && d.rest == 0)
    set_reference(period);
  else if (!d.ref_set)
    d.integ_ref = d.integ;
  else
    d.integ_ref = bound(d.integ_ref + round_shift(d.drift * period, 16));

  /* bookkeeping */
  if (run && !hold && d.rest) d.rest--;
  if (valid) d.b_last = b;
  d.prev_valid = valid != 0;
  d.prev_period = period;
  d.holdover = hold;
  d.kp_eff = kp_eff;
  *flags = sat_evt | (holdover_evt << 1) | (hold << 2);
  return run;
}

long long disc_model_integrator(void) { return (long long)d.integ; }

long long disc_model_drift(void) { return (long long)d.drift; }

long long disc_model_rate(void) { return (long long)d.rate; }

int disc_model_sat(void) { return d.sat_hi | (d.sat_lo << 1); }

#ifdef __cplusplus
}
#endif
