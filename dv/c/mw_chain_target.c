#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef __int128 wide_t;

#define TARGET_FRAC 48
#define TICK_MASK ((((uint64_t)1) << 48) - 1)
#define QUARTER_PER_MS 20460
#define K_T ((wide_t)1509681534992390ll)
#define K_PS ((wide_t)3203128055ll)

double chain_delay(long long tick);

static wide_t floor_shift(wide_t value, int shift) {
  wide_t unit = (wide_t)1 << shift;
  wide_t quotient = value / unit;
  if (value % unit != 0 && value < 0) quotient -= 1;
  return quotient;
}

/* v / 2^n rounded half away from zero */
static wide_t round_shift(wide_t value, int shift) {
  wide_t half;
  if (shift == 0) return value;
  half = (wide_t)1 << (shift - 1);
  if (value >= 0) return (value + half) >> shift;
  return -((-value + half) >> shift);
}

static int64_t signed48(uint64_t value) {
  value &= TICK_MASK;
  return (value >> 47) ? (int64_t)value - ((int64_t)1 << 48) : (int64_t)value;
}

/* ps to 2^-48 tick, as the time base converts cable delay and user offset */
static wide_t ps_to_ticks48(int32_t ps) { return floor_shift((wide_t)ps * K_T, 16); }

/* predicted range at the epoch tick, 32.32, by the time solution's Horner form */
long long chain_rho(long long c0, int c1, int c2, long long t_ref, long long ts) {
  int64_t dt = signed48((uint64_t)ts - (uint64_t)t_ref);
  wide_t m2, c1e, m1;
  if (dt > 2147483647ll) dt = 2147483647ll;
  if (dt < -2147483648ll) dt = -2147483648ll;
  m2 = (wide_t)c2 * dt;
  c1e = (wide_t)c1 + round_shift(m2, 32);
  m1 = c1e * dt;
  return (long long)(uint64_t)((uint64_t)c0 + (uint64_t)(int64_t)round_shift(m1, 16));
}

/* true residual at the epoch tick ts, ticks: true pseudorange minus the quantized prediction,
   evaluated at tp as the time solution does */
double chain_true_residual(long long c0, int c1, int c2, long long t_ref, long long ts, long long tp) {
  long long rho = chain_rho(c0, c1, c2, t_ref, tp);
  double whole = (double)(rho >> 32);
  double part = (double)(rho & 0xffffffffll) / 4294967296.0;
  return chain_delay(ts) - (whole + part);
}

/* target of the next pulse, its edge and the correction, from the values the target is formed from */
void chain_target(long long boundary, long long bias, long long rate, int holdover, int period_ms,
                  int cable_ps, int user_ps, long long *edge, long long *correction, int *correction_ps,
                  double *exact_ps, int *clamped) {
  wide_t offset = (wide_t)bias * ((wide_t)1 << 16);
  wide_t limit = ((wide_t)QUARTER_PER_MS * period_ms) << TARGET_FRAC;
  wide_t target, numer, denom;
  uint64_t tick, fraction;
  int64_t corr;
  if (!holdover) offset += (wide_t)rate * period_ms;
  offset += ps_to_ticks48(user_ps) - ps_to_ticks48(cable_ps);
  *clamped = 0;
  if (offset > limit) {
    offset = limit;
    *clamped = 1;
  }
  if (offset < -limit) {
    offset = -limit;
    *clamped = 1;
  }
  target = (((wide_t)((uint64_t)boundary & TICK_MASK)) << TARGET_FRAC) + offset;
  tick = (uint64_t)(target >> TARGET_FRAC) & TICK_MASK;
  fraction = (uint64_t)target & TICK_MASK;
  if (fraction >= ((uint64_t)1 << 47)) tick = (tick + 1) & TICK_MASK;
  corr = signed48(fraction);
  *edge = (long long)tick;
  *correction = corr;
  *correction_ps = (int)round_shift((wide_t)corr * K_PS, 66);

  /* exact picoseconds: one tick is 12,500,000 / 1,023 ps */
  numer = (wide_t)corr * 12500000;
  denom = (wide_t)1023 << TARGET_FRAC;
  *exact_ps = (double)(numer / denom) + (double)(numer % denom) / (double)denom;
}

/* steering step of the disciplining loop, with constant gains and no preset, drift or holdover */
static wide_t integrator;

void chain_disc_reset(void) { integrator = 0; }

long long chain_disc_integrator(void) { return (long long)integrator; }

static wide_t saturate64(wide_t value) {
  wide_t high = ((wide_t)1 << 63) - 1;
  if (value > high) return high;
  if (value < -high - 1) return -high - 1;
  return value;
}

static wide_t gain_product(int word, long long value) {
  uint32_t bits = (uint32_t)word;
  int exponent = (int)(bits >> 27);
  int32_t mantissa = (int32_t)(bits << 5) >> 5;
  return saturate64(round_shift((wide_t)mantissa * value, exponent + 8));
}

int chain_disc_step(long long bias, int kp, int ki, int center, int low, int high) {
  wide_t upper = (wide_t)(high - center) << 32;
  wide_t lower = (wide_t)(low - center) << 32;
  wide_t increment = gain_product(ki, bias);
  wide_t proportional = gain_product(kp, bias);
  wide_t next = integrator + increment;
  wide_t word;
  if (next > upper) next = upper;
  if (next < lower) next = lower;
  word = center + round_shift(saturate64(proportional + next), 32);
  if ((word > high && increment > 0) || (word < low && increment < 0)) {
    next = integrator;
    word = center + round_shift(saturate64(proportional + next), 32);
  }
  integrator = next;
  if (word > high) return high;
  if (word < low) return low;
  return (int)word;
}

/* holdover entered before the reference integrator was first set: the drift is 0, so the
   integrator holds and every holdover epoch sends the same word */
int chain_disc_hold(int center, int low, int high) {
  wide_t word = center + round_shift(saturate64(integrator), 32);
  if (word > high) return high;
  if (word < low) return low;
  return (int)word;
}

/* bumpless return to steering: the proportional gain goes from 0 back to kp on the last bias */
void chain_disc_resume(long long last_bias, int kp, int center, int low, int high) {
  wide_t upper = (wide_t)(high - center) << 32;
  wide_t lower = (wide_t)(low - center) << 32;
  wide_t next = integrator - gain_product(kp, last_bias);
  if (next > upper) next = upper;
  if (next < lower) next = lower;
  integrator = next;
}

/* bumpless change of the proportional gain in force, on the bias of the last valid epoch */
void chain_disc_switch(long long last_bias, int kp_old, int kp_new, int center, int low, int high) {
  wide_t upper = (wide_t)(high - center) << 32;
  wide_t lower = (wide_t)(low - center) << 32;
  wide_t next = integrator + gain_product(kp_old, last_bias) - gain_product(kp_new, last_bias);
  if (next > upper) next = upper;
  if (next < lower) next = lower;
  integrator = next;
}

#ifdef __cplusplus
}
#endif
