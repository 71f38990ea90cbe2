#include <math.h>
#include <stdint.h>
#include <string.h>

#include "mw_carr_offset.h"

#ifdef __cplusplus
extern "C" {
#endif

#define NCH 12
#define CHIPS 1023
#define TICKS_PER_MS 81840u
#define AID_DIV 1540u
#define M48 ((1ull << 48) - 1)
#define MAX_EVENTS 64

enum { IDLE, WAITING, RUNNING };
enum { OUT_DUMP, OUT_START_ERR, OUT_DEADLINE, OUT_OVERRUN, OUT_HO_DROP, OUT_LATCH, OUT_GEN, OUT_RUNNING, OUT_TXC_REFUSE,
       OUT_LAGGED };

static const int carrier_cos[8] = {2, 1, -1, -2, -2, -1, 1, 2};
static const int carrier_sin[8] = {1, 2, 2, 1, -1, -2, -2, -1};
/* early, prompt and late chip offsets for dither positions -1 to 2 */
static const int replica[4][3] = {{0, -1, -1}, {0, 0, -1}, {1, 0, 0}, {1, 1, 0}};

typedef struct {
  int mode;
  uint32_t P, C, F, WC, WK, R;
  int K;
  uint64_t X;
  int32_t sums[6];
  int pend_words_valid;
  uint32_t pend_carr, pend_code;
  int corr_valid;
  int32_t corr_value;
  int txc_taken;
  int G;
  int epochs;
  int first;
  uint64_t start_tick;
  int64_t start_clock;
  uint32_t init_carr, init_code;
  int waiting_host;
  int word_current;
  uint32_t bits_current, bits_following;
  int prev_last;
  int pending;
  uint64_t dump_values[9];
  int latch_valid;
  uint64_t latch_values[7];
  int lagged;
} channel_t;

typedef struct {
  int kind;
  int ch;
  uint64_t values[11];
} event_t;

typedef struct {
  int valid;
  int ch;
  int host;
  int64_t due;
  uint32_t words[4];
  uint64_t tx, start_tick, tick;
} record_t;

static channel_t channels[NCH];
static uint32_t code_ram[512];
static uint8_t code_written[512];
static int64_t clock_count;
static uint64_t tick_history[4];
static uint64_t step_history[8];
static int64_t last_used;
static int used_since_reset;
static record_t deferred[4][2];
static uint32_t accumulator, carr_aid, code_aid, aid_rem;
static int enable_mask, prev_enable;
static uint64_t meas_tick;
static event_t events[MAX_EVENTS];
static int event_count;
static int shown_gen[NCH], shown_running[NCH], shown_lagged[NCH];

/* staged inputs of the clock */
static int staged_enable = -1;
static uint64_t staged_step;
static int staged_start_valid, staged_start_ch;
static uint32_t staged_start[4];
static uint64_t staged_start_tx, staged_start_tick;
static int staged_ho_valid, staged_ho_ch;
static uint32_t staged_ho[4];
static uint64_t staged_ho_tx, staged_ho_tick;
static int staged_upd_valid, staged_upd_ch, staged_upd_gen;
static uint32_t staged_upd_carr, staged_upd_code;
static int staged_txc_valid, staged_txc_ch, staged_txc_gen;
static int32_t staged_txc_ticks;
static int staged_aid_valid;
static uint32_t staged_aid[3];
static int staged_wr_valid, staged_wr_addr;
static uint32_t staged_wr_data;

static void emit(int kind, int ch, const uint64_t *values, int count) {
  if (event_count >= MAX_EVENTS) return;
  events[event_count].kind = kind;
  events[event_count].ch = ch;
  memset(events[event_count].values, 0, sizeof(events[event_count].values));
  for (int i = 0; i < count; i++) events[event_count].values[i] = values[i];
  event_count++;
}

/* carrier table offset of phase bits 29:20, folded about the step pair */
static int carr_offset(uint32_t phase) {
  int position = (int)((phase >> 20) & 511u);
  if ((phase >> 29) & 1u) return carr_offset_table[511 - position];
  return -carr_offset_table[position];
}

static uint32_t lfsr_step(uint32_t value) {
  uint32_t bit = ((value >> 30) ^ (value >> 27)) & 1u;
  return ((value << 1) | bit) & 0x7fffffffu;
}

static int last_bit_of(int word) { return word == 31 ? 30 : 31; }

/* a word not written since reset reads as zero */
static uint32_t ram_word(int ch, int word) {
  int address = 32 * ch + ((word + 32) % 32);
  return code_written[address] ? code_ram[address] : 0u;
}

static void fetch_window(int ch) {
  channel_t *c = &channels[ch];
  int word = c->K >> 5;
  int previous = (word + 31) % 32;
  c->word_current = word;
  c->bits_current = ram_word(ch, word);
  c->bits_following = ram_word(ch, word + 1);
  c->prev_last = (ram_word(ch, previous) >> last_bit_of(previous)) & 1u;
}

static int chip_of(int ch, int n) {
  channel_t *c = &channels[ch];
  int word;
  n = (n + CHIPS) % CHIPS;
  word = n >> 5;
  if (word == c->word_current) return (c->bits_current >> (n & 31)) & 1u;
  if (word == (c->word_current + 1) % 32) return (c->bits_following >> (n & 31)) & 1u;
  return c->prev_last;
}

static void enter_word(int ch) {
  channel_t *c = &channels[ch];
  c->prev_last = (c->bits_current >> last_bit_of(c->word_current)) & 1u;
  c->word_current = c->K >> 5;
  c->bits_current = c->bits_following;
  c->bits_following = ram_word(ch, c->word_current + 1);
}

void mw_bank_reset(void) {
  memset(channels, 0, sizeof(channels));
  memset(code_written, 0, sizeof(code_written));
  memset(deferred, 0, sizeof(deferred));
  clock_count = 0;
  last_used = 0;
  used_since_reset = 0;
  accumulator = carr_aid = code_aid = aid_rem = 0;
  enable_mask = prev_enable = 0;
  meas_tick = 0;
  event_count = 0;
  memset(step_history, 0, sizeof(step_history));
  staged_step = 0;
  for (int ch = 0; ch < NCH; ch++) shown_gen[ch] = shown_running[ch] = shown_lagged[ch] = 0;
  staged_enable = -1;
  staged_start_valid = staged_ho_valid = staged_upd_valid = staged_txc_valid = 0;
  staged_aid_valid = staged_wr_valid = 0;
}

void mw_bank_code_write(int address, int data) {
  staged_wr_valid = 1;
  staged_wr_addr = address;
  staged_wr_data = (uint32_t)data;
}

int mw_bank_code_word(int address) {
  address &= 511;
  return code_written[address] ? (int)code_ram[address] : 0;
}

void mw_bank_enable(int mask) { staged_enable = mask & 0xfff; }

void mw_bank_step(int ticks) { staged_step = (uint64_t)(int64_t)ticks & M48; }

void mw_bank_update(int ch, int gen, int carr, int code) {
  staged_upd_valid = 1;
  staged_upd_ch = ch;
  staged_upd_gen = gen;
  staged_upd_carr = (uint32_t)carr;
  staged_upd_code = (uint32_t)code;
}

void mw_bank_txc(int ch, int gen, int ticks) {
  staged_txc_valid = 1;
  staged_txc_ch = ch;
  staged_txc_gen = gen;
  staged_txc_ticks = ticks;
}

void mw_bank_start(int ch, int carr, int code, int chip, int frac, long long tx, long long start_tick,
                   int handover) {
  if (handover) {
    staged_ho_valid = 1;
    staged_ho_ch = ch;
    staged_ho[0] = (uint32_t)carr;
    staged_ho[1] = (uint32_t)code;
    staged_ho[2] = (uint32_t)chip;
    staged_ho[3] = (uint32_t)frac;
    staged_ho_tx = (uint64_t)tx & M48;
    staged_ho_tick = (uint64_t)start_tick & M48;
  } else {
    staged_start_valid = 1;
    staged_start_ch = ch;
    staged_start[0] = (uint32_t)carr;
    staged_start[1] = (uint32_t)code;
    staged_start[2] = (uint32_t)chip;
    staged_start[3] = (uint32_t)frac;
    staged_start_tx = (uint64_t)tx & M48;
    staged_start_tick = (uint64_t)start_tick & M48;
  }
}

void mw_bank_aid(int carr, int code, int rem) {
  staged_aid_valid = 1;
  staged_aid[0] = (uint32_t)carr;
  staged_aid[1] = (uint32_t)code;
  staged_aid[2] = (uint32_t)rem & 0x7ffu;
}

void mw_bank_ack(int ch) {
  if (ch >= 0 && ch < NCH) channels[ch].pending = 0;
}

int mw_bank_pending(int ch) { return channels[ch].pending; }

/* the lagged flag as ch_lagged shows it from the next clock */
int mw_bank_lagged(int ch) { return channels[ch].lagged; }

/* s_meas_valid of a channel's latch at the last epoch strobe */
int mw_bank_latch_valid(int ch) { return channels[ch].latch_valid; }

/* dump register of a channel: gen, first, six sums, transmit-epoch tick, init words */
void mw_bank_dump(int ch, long long *gen, long long *first, long long *ie, long long *qe,
                  long long *ip, long long *qp, long long *il, long long *ql, long long *tx,
                  long long *init_carr, long long *init_code) {
  channel_t *c = &channels[ch];
  *gen = (long long)c->dump_values[0];
  *first = (long long)c->dump_values[1];
  *ie = (long long)c->dump_values[2];
  *qe = (long long)c->dump_values[3];
  *ip = (long long)c->dump_values[4];
  *qp = (long long)c->dump_values[5];
  *il = (long long)c->dump_values[6];
  *ql = (long long)c->dump_values[7];
  *tx = (long long)c->dump_values[8];
  *init_carr = c->init_carr;
  *init_code = c->init_code;
}

static void code_epoch(int ch) {
  channel_t *c = &channels[ch];
  uint64_t none[1] = {0};
  int armed = c->epochs >= 1;
  if (c->pending) emit(OUT_OVERRUN, ch, none, 0);
  c->dump_values[0] = (uint64_t)c->G;
  c->dump_values[1] = (uint64_t)c->first;
  for (int i = 0; i < 6; i++) c->dump_values[2 + i] = (uint64_t)c->sums[i] & 0x3ffffu;
  c->dump_values[8] = c->X;
  c->pending = 1;
  emit(OUT_DUMP, ch, none, 0);
  memset(c->sums, 0, sizeof(c->sums));
  c->first = 0;
  /* the correction pending after the sample's own clock applies */
  {
    int64_t correction = 0;
    if (c->corr_valid) {
      correction = c->corr_value;
      c->corr_valid = 0;
      c->txc_taken = 1;
    }
    c->X = (c->X + TICKS_PER_MS + (uint64_t)correction) & M48;
  }
  if (c->pend_words_valid) {
    c->WC = c->pend_carr;
    c->WK = c->pend_code;
    c->pend_words_valid = 0;
  } else if (armed) {
    emit(OUT_DEADLINE, ch, none, 0);
  }
  if (c->epochs < 2) c->epochs++;
}

/* a channel running or waiting at the sample, its start sample included, with no start taking
   effect in this clock */
static int slips(int ch) {
  const channel_t *c = &channels[ch];
  if (!((enable_mask >> ch) & 1)) return 0;
  if (c->mode == RUNNING) return 1;
  return c->mode == WAITING && c->start_clock != clock_count - 2;
}

/* off: the sample did not come exactly five clocks after the previous used sample */
static void process_sample(int data, uint64_t tick, uint64_t lead, int epoch, int off) {
  int magnitude = (data & 1) ? 3 : 1;
  int x = (data & 2) ? -magnitude : magnitude;
  uint32_t total = accumulator + aid_rem;
  uint32_t carry = total >= AID_DIV ? 1u : 0u;
  accumulator = (total - AID_DIV * carry) & 0x7ffu;
  if (epoch) meas_tick = tick;
  for (int ch = 0; ch < NCH; ch++) {
    channel_t *c = &channels[ch];
    int process = ((enable_mask >> ch) & 1) &&
                  (c->mode == RUNNING ||
                   (c->mode == WAITING && ((lead - c->start_tick) & M48) < (1ull << 47)));
    /* a start sample five clocks or more after the start tick missed a slot before it */
    int late = c->mode == WAITING && process && ((lead - c->start_tick) & M48) >= 5;
    int lags = (off && slips(ch)) || late;
    if (epoch) {
      c->latch_valid = process && !c->lagged && !lags;
      c->latch_values[0] = (uint64_t)c->G;
      c->latch_values[1] = (uint64_t)c->K;
      c->latch_values[2] = c->F;
      c->latch_values[3] = c->X;
      c->latch_values[4] = c->C;
      c->latch_values[5] = c->P;
      c->latch_values[6] = (uint64_t)c->txc_taken;
      c->txc_taken = 0;
    }
    if (lags) c->lagged = 1;
    if (!process) continue;
    if (c->mode == WAITING) c->mode = RUNNING;

    /* replica */
    {
      /* centred dither: carrier -255 to +255, code -510 to +510 */
      int dc = (int)(c->R & 0xffu);
      int dk = (int)((c->R >> 16) & 0xffu);
      int j = (((int)(c->P >> 20) + carr_offset(c->P) + 2 * dc - 255) & 4095) >> 9;
      int v = (int)(c->F >> 19) + 4 * dk - 510;
      int h = v < 0 ? -1 : v / 4096;
      for (int k = 0; k < 3; k++) {
        int chip = 1 - 2 * chip_of(ch, c->K + replica[h + 1][k]);
        c->sums[2 * k] += x * carrier_cos[j] * chip;
        c->sums[2 * k + 1] += -x * carrier_sin[j] * chip;
      }
    }

    /* advance */
    {
      uint32_t inc_c = c->WC + carr_aid;
      uint64_t phase = (uint64_t)c->P + inc_c;
      uint32_t inc_k = c->WK + code_aid + carry;
      uint64_t frac = (uint64_t)c->F + inc_k;
      c->P = (uint32_t)phase;
      if (phase >> 32) c->C++;
      c->F = (uint32_t)frac;
      c->R = lfsr_step(c->R);
      if (frac >> 32) {
        int old_word = c->K >> 5;
        if (c->K == CHIPS - 1) {
          c->K = 0;
          code_epoch(ch);
        } else {
          c->K++;
        }
        if ((c->K >> 5) != old_word) enter_word(ch);
      }
    }
  }
}

/* returns 1 when the record is taken */
static int start_channel(int ch, const uint32_t *words, uint64_t tx, uint64_t start_tick, uint64_t tick,
                         int host) {
  channel_t *c = &channels[ch];
  uint64_t d = (start_tick - tick) & M48;
  uint64_t none[1] = {0};
  if (ch >= NCH || !((enable_mask >> ch) & 1)) return 0;
  if (d >= (1ull << 47) || d < 64) {
    emit(OUT_START_ERR, ch, none, 0);
    return 0;
  }
  c->mode = WAITING;
  c->G = (c->G + 1) & 15;
  c->P = 0;
  c->C = 0;
  c->F = words[3];
  c->K = (int)words[2];
  c->X = tx;
  c->WC = words[0];
  c->WK = words[1];
  c->init_carr = c->WC;
  c->init_code = c->WK;
  c->R = 0x4d570000u + 0x1111u * (uint32_t)(ch + 1);
  memset(c->sums, 0, sizeof(c->sums));
  c->pending = 0;
  c->pend_words_valid = 0;
  c->corr_valid = 0;
  c->txc_taken = 0;
  c->epochs = 0;
  c->first = 1;
  c->lagged = 0;
  c->start_tick = start_tick;
  c->start_clock = clock_count - 2;
  c->waiting_host = host;
  fetch_window(ch);
  return 1;
}

static void defer(int host, int ch, const uint32_t *words, uint64_t tx, uint64_t start_tick, uint64_t tick) {
  record_t *slot = &deferred[(clock_count + 2) & 3][host ? 0 : 1];
  slot->valid = 1;
  slot->ch = ch;
  slot->host = host;
  slot->due = clock_count + 2;
  memcpy(slot->words, words, sizeof(slot->words));
  slot->tx = tx;
  slot->start_tick = start_tick;
  slot->tick = tick;
}

/* one clock: loop words, records of two clocks before, enable clear, the sample, then the rest */
int mw_bank_clock(int valid, int data, long long tick_in, int epoch) {
  uint64_t tick = (uint64_t)tick_in & M48;
  uint64_t none[1] = {0};
  record_t *host = &deferred[clock_count & 3][0];
  record_t *handover = &deferred[clock_count & 3][1];
  int cleared = 0;
  event_count = 0;

  /* a clock with no sample and nothing staged, due or stepping only moves the histories */
  if (!valid && staged_enable < 0 && !staged_step && !staged_start_valid && !staged_ho_valid &&
      !staged_upd_valid && !staged_txc_valid && !staged_aid_valid && !staged_wr_valid && !host->valid &&
      !handover->valid && (clock_count < 4 || !step_history[(clock_count - 4) & 7])) {
    step_history[clock_count & 7] = 0;
    tick_history[clock_count & 3] = tick;
    prev_enable = enable_mask;
    clock_count++;
    return 0;
  }
  if (staged_enable >= 0) {
    cleared = prev_enable & ~staged_enable;
    enable_mask = staged_enable;
    staged_enable = -1;
  }

  /* loop words and corrections of this clock count at a code epoch in it */
  if (staged_upd_valid && staged_upd_ch < NCH && channels[staged_upd_ch].G == staged_upd_gen) {
    channels[staged_upd_ch].pend_words_valid = 1;
    channels[staged_upd_ch].pend_carr = staged_upd_carr;
    channels[staged_upd_ch].pend_code = staged_upd_code;
  }
  if (staged_txc_valid && staged_txc_ch < NCH && channels[staged_txc_ch].G == staged_txc_gen) {
    channels[staged_txc_ch].corr_valid = 1;
    channels[staged_txc_ch].corr_value = staged_txc_ticks;
  } else if (staged_txc_valid && staged_txc_ch < NCH) {
    emit(OUT_TXC_REFUSE, staged_txc_ch, none, 0);
  }

  /* records of clock c - 2 */
  if (host->valid && host->due != clock_count) host->valid = 0;
  if (handover->valid && handover->due != clock_count) handover->valid = 0;
  /* a record for a disabled channel, or above channel 11, is ignored before anything else */
  if (handover->valid && (handover->ch >= NCH || !((enable_mask >> handover->ch) & 1))) handover->valid = 0;
  if (handover->valid) {
    int ch = handover->ch;
    int waiting_host = ch < NCH && channels[ch].mode == WAITING && channels[ch].waiting_host;
    if ((host->valid && host->ch == ch) || waiting_host) {
      emit(OUT_HO_DROP, ch, none, 0);
      handover->valid = 0;
    }
  }
  if (host->valid) {
    /* a host record that replaces a waiting handover drops it */
    int ch = host->ch;
    int waiting_handover = ch < NCH && channels[ch].mode == WAITING && !channels[ch].waiting_host;
    if (start_channel(ch, host->words, host->tx, host->start_tick, host->tick, 1) && waiting_handover)
      emit(OUT_HO_DROP, ch, none, 0);
  }
  if (handover->valid)
    start_channel(handover->ch, handover->words, handover->tx, handover->start_tick, handover->tick, 0);
  host->valid = 0;
  handover->valid = 0;
  for (int ch = 0; ch < NCH; ch++) {
    if ((cleared >> ch) & 1) {
      channel_t *c = &channels[ch];
      c->G = (c->G + 1) & 15;
      c->mode = IDLE;
      c->pending = 0;
      c->pend_words_valid = 0;
      c->corr_valid = 0;
      c->txc_taken = 0;
      c->waiting_host = 0;
      c->lagged = 0;
    }
  }

  /* a step reaches the tick of three clocks before in the fourth clock after
     its strobe; the start tick of a record of its clock or earlier moves with it */
  step_history[clock_count & 7] = staged_step;
  staged_step = 0;
  if (clock_count >= 4) {
    uint64_t step = step_history[(clock_count - 4) & 7];
    for (int ch = 0; ch < NCH; ch++) {
      channel_t *c = &channels[ch];
      if (c->mode == WAITING && c->start_clock <= clock_count - 4)
        c->start_tick = (c->start_tick + step) & M48;
    }
  }

  /* the start condition takes the tick of three clocks before, plus 3 */
  tick_history[clock_count & 3] = tick;
  if (valid && used_since_reset && clock_count == last_used + 1) {
    /* a sample right after a used sample is not used, and every running or waiting channel lags */
    for (int ch = 0; ch < NCH; ch++)
      if (slips(ch)) channels[ch].lagged = 1;
    if (epoch) {
      meas_tick = tick;
      for (int ch = 0; ch < NCH; ch++) {
        channels[ch].latch_valid = 0;
        channels[ch].txc_taken = 0;
      }
    }
  } else if (valid) {
    uint64_t lead = clock_count >= 3 ? (tick_history[(clock_count - 3) & 3] + 3) & M48 : tick;
    process_sample(data, tick, lead, epoch, used_since_reset && clock_count - last_used != 5);
    last_used = clock_count;
    used_since_reset = 1;
  }
  if (valid && epoch) {
    for (int ch = 0; ch < NCH; ch++) {
      channel_t *c = &channels[ch];
      uint64_t values[9] = {0};
      values[0] = (uint64_t)c->latch_valid;
      if (c->latch_valid) {
        for (int i = 0; i < 6; i++) values[1 + i] = c->latch_values[i];
        values[8] = c->latch_values[6];
      }
      values[7] = meas_tick;
      emit(OUT_LATCH, ch, values, 9);
    }
  }

  if (staged_start_valid)
    defer(1, staged_start_ch, staged_start, staged_start_tx, staged_start_tick, tick);
  if (staged_ho_valid) defer(0, staged_ho_ch, staged_ho, staged_ho_tx, staged_ho_tick, tick);
  if (staged_aid_valid) {
    carr_aid = staged_aid[0];
    code_aid = staged_aid[1];
    aid_rem = staged_aid[2];
  }
  if (staged_wr_valid) {
    code_ram[staged_wr_addr & 511] = staged_wr_data;
    code_written[staged_wr_addr & 511] = 1;
  }
  prev_enable = enable_mask;
  staged_start_valid = staged_ho_valid = staged_upd_valid = staged_txc_valid = 0;
  staged_aid_valid = staged_wr_valid = 0;

  /* generation and running changes, seen from the next clock */
  for (int ch = 0; ch < NCH; ch++) {
    uint64_t value[1];
    int running = channels[ch].mode == RUNNING;
    if (channels[ch].G != shown_gen[ch]) {
      shown_gen[ch] = channels[ch].G;
      value[0] = (uint64_t)channels[ch].G;
      emit(OUT_GEN, ch, value, 1);
    }
    if (running != shown_running[ch]) {
      shown_running[ch] = running;
      value[0] = (uint64_t)running;
      emit(OUT_RUNNING, ch, value, 1);
    }
    if (channels[ch].lagged != shown_lagged[ch]) {
      shown_lagged[ch] = channels[ch].lagged;
      value[0] = (uint64_t)channels[ch].lagged;
      emit(OUT_LAGGED, ch, value, 1);
    }
  }
  clock_count++;
  return event_count;
}

void mw_bank_event(int index, int *kind, int *ch, long long *v0, long long *v1, long long *v2,
                   long long *v3, long long *v4, long long *v5, long long *v6, long long *v7) {
  event_t *e = &events[index];
  *kind = e->kind;
  *ch = e->ch;
  *v0 = (long long)e->values[0];
  *v1 = (long long)e->values[1];
  *v2 = (long long)e->values[2];
  *v3 = (long long)e->values[3];
  *v4 = (long long)e->values[4];
  *v5 = (long long)e->values[5];
  *v6 = (long long)e->values[6];
  *v7 = (long long)e->values[7];
}

/* further values of an event; slot 8 of a latch is its correction flag */
long long mw_bank_event_value(int index, int slot) { return (long long)events[index].values[slot]; }

/* signal: C/A codes, trajectories, thermal noise and 2-bit quantization */
#define MAX_SIGNALS 12
#define CHIPS_PER_S 1.023e6

typedef struct {
  int active;
  uint8_t code[CHIPS];
  double chip0, chip_rate, chip_accel;
  double carrier0, carrier_freq, carrier_accel;
  double amplitude;
  uint64_t data_seed;
} signal_t;

static signal_t signals[MAX_SIGNALS];
static double noise_sigma = 1.0, quant_threshold = 1.0;
static uint64_t noise_state = 1;
/* front end: 1 / (sigma sqrt 2) of its Gaussian response in chips, or 0 for none */
static double front_scale;

/* step response 0.5 (1 + erf(x)) in cubic Hermite pieces of 1/512 over |x| < 6, within 1e-13 of
   erf; beyond 6 it is 0 or 1 to 1e-17 */
#define FRONT_PER_UNIT 512
#define FRONT_REACH 6
#define FRONT_PIECES (2 * FRONT_REACH * FRONT_PER_UNIT)
static double front_pieces[FRONT_PIECES][4];
static int front_built;
static const int g2_taps[37][2] = {
    {2, 6}, {3, 7}, {4, 8}, {5, 9}, {1, 9}, {2, 10}, {1, 8}, {2, 9}, {3, 10}, {2, 3},
    {3, 4}, {5, 6}, {6, 7}, {7, 8}, {8, 9}, {9, 10}, {1, 4}, {2, 5}, {3, 6}, {4, 7},
    {5, 8}, {6, 9}, {1, 3}, {4, 6}, {5, 7}, {6, 8}, {7, 9}, {8, 10}, {1, 6}, {2, 7},
    {3, 8}, {4, 9}, {5, 10}, {4, 10}, {1, 7}, {2, 8}, {4, 10}};

void mw_ca_code(int prn, uint8_t *chips) {
  int g1[10], g2[10];
  int a = g2_taps[prn - 1][0] - 1, b = g2_taps[prn - 1][1] - 1;
  for (int i = 0; i < 10; i++) g1[i] = g2[i] = 1;
  for (int n = 0; n < CHIPS; n++) {
    int in1 = g1[2] ^ g1[9];
    int in2 = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9];
    chips[n] = (uint8_t)(g1[9] ^ g2[a] ^ g2[b]);
    for (int i = 9; i > 0; i--) {
      g1[i] = g1[i - 1];
      g2[i] = g2[i - 1];
    }
    g1[0] = in1;
    g2[0] = in2;
  }
}

/* code RAM word w of a PRN: bit i is chip 32 w + i */
int mw_ca_word(int prn, int word) {
  uint8_t chips[CHIPS];
  uint32_t value = 0;
  mw_ca_code(prn, chips);
  for (int bit = 0; bit < 32; bit++) {
    int chip = 32 * word + bit;
    if (chip < CHIPS && chips[chip]) value |= 1u << bit;
  }
  return (int)value;
}

/* navigation data of 20 code periods a bit, from a hash of the seed and the bit number; 0 turns it off */
void mw_sig_data(int index, long long seed) { signals[index].data_seed = (uint64_t)seed; }

static int data_sign(const signal_t *s, double chips) {
  uint64_t bit, hash;
  if (s->data_seed == 0) return 1;
  bit = (uint64_t)(int64_t)floor(floor(chips / CHIPS) / 20.0);
  hash = (bit + s->data_seed) * 0x9e3779b97f4a7c15ull;
  hash ^= hash >> 31;
  hash *= 0xbf58476d1ce4e5b9ull;
  hash ^= hash >> 29;
  return (hash & 1) ? -1 : 1;
}

void mw_sig_noise(long long seed, double sigma, double threshold) {
  noise_state = (uint64_t)seed * 0x9e3779b97f4a7c15ull + 1;
  noise_sigma = sigma;
  quant_threshold = threshold;
}

/* code phase in chips and carrier phase in cycles at sample 0, rates per second, C/N0 in dB-Hz */
void mw_sig_config(int index, int prn, double chip0, double chip_rate, double chip_accel, double carrier0,
                   double carrier_freq, double carrier_accel, double cn0_dbhz) {
  signal_t *s = &signals[index];
  s->active = prn > 0;
  if (!s->active) return;
  mw_ca_code(prn, s->code);
  s->chip0 = chip0;
  s->chip_rate = chip_rate;
  s->chip_accel = chip_accel;
  s->carrier0 = carrier0;
  s->carrier_freq = carrier_freq;
  s->carrier_accel = carrier_accel;
  s->amplitude = sqrt(4.0 * noise_sigma * noise_sigma * pow(10.0, cn0_dbhz / 10.0) / 16.368e6);
  s->data_seed = 0;
}

static void front_build(void) {
  const double width = 1.0 / FRONT_PER_UNIT;
  const double root_pi = sqrt(M_PI);
  for (int i = 0; i < FRONT_PIECES; i++) {
    double x0 = (double)(i - FRONT_PIECES / 2) / FRONT_PER_UNIT;
    double x1 = (double)(i + 1 - FRONT_PIECES / 2) / FRONT_PER_UNIT;
    double g0 = 0.5 * (1.0 + erf(x0));
    double g1 = 0.5 * (1.0 + erf(x1));
    double d0 = width * exp(-x0 * x0) / root_pi;
    double d1 = width * exp(-x1 * x1) / root_pi;
    front_pieces[i][0] = g0;
    front_pieces[i][1] = d0;
    front_pieces[i][2] = 3.0 * (g1 - g0) - (2.0 * d0 + d1);
    front_pieces[i][3] = 2.0 * (g0 - g1) + (d0 + d1);
  }
  front_built = 1;
}

static double front_step(double x) {
  double y = (x + FRONT_REACH) * FRONT_PER_UNIT;
  const double *piece;
  double t;
  int index;
  if (y <= 0.0) return 0.0;
  if (y >= FRONT_PIECES) return 1.0;
  index = (int)y;
  t = y - (double)index;
  piece = front_pieces[index];
  return piece[0] + t * (piece[1] + t * (piece[2] + t * piece[3]));
}

/* A Gaussian lowpass of -3 dB bandwidth W/2 about the carrier, W two-sided, acts on the chip
   waveform in continuous time, so each sample sees where the chip edges lie within it. Its sigma
   is sqrt(ln 2) / (pi W) seconds, kept here in chips. Returns 1 / (sigma sqrt 2) in chips, or 0
   for no filter. */
double mw_front_scale(double bandwidth_hz) {
  double sigma = bandwidth_hz > 0 ? CHIPS_PER_S * sqrt(log(2.0)) / (M_PI * bandwidth_hz) : 0.0;
  if (!front_built) front_build();
  return sigma > 0 ? 1.0 / (sigma * sqrt(2.0)) : 0.0;
}

/* Level of a chip at a phase within it: the chips before, at and after it (code times data sign)
   weighted by the step response at its two edges. Edges a chip or more away weigh below 1e-12 at
   2 MHz and are left out. The chain and multi-satellite signal models call this too. */
double mw_front_level(double before, double now, double after, double phase, double scale) {
  double rise, fall;
  if (!front_built) front_build();
  rise = front_step(phase * scale);
  fall = front_step((phase - 1.0) * scale);
  return before * (1.0 - rise) + now * (rise - fall) + after * fall;
}

/* the noise stays white; 0 turns the filter off */
void mw_sig_filter(double bandwidth_hz) { front_scale = mw_front_scale(bandwidth_hz); }

static double band_limited_level(const signal_t *s, double chips, long index) {
  double whole = floor(chips);
  int sign = data_sign(s, whole);
  int sign_before = index == 0 ? data_sign(s, whole - 1.0) : sign;
  int sign_after = index == CHIPS - 1 ? data_sign(s, whole + 1.0) : sign;
  double before = (1.0 - 2.0 * s->code[index == 0 ? CHIPS - 1 : index - 1]) * sign_before;
  double now = (1.0 - 2.0 * s->code[index]) * sign;
  double after = (1.0 - 2.0 * s->code[index == CHIPS - 1 ? 0 : index + 1]) * sign_after;
  return mw_front_level(before, now, after, chips - whole, front_scale);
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

/* sample n ahead of the quantizer */
double mw_sig_value(long long n) {
  double t = (double)n / 16.368e6;
  double value = noise_sigma > 0 ? noise_sigma * gaussian() : 0.0;
  for (int i = 0; i < MAX_SIGNALS; i++) {
    signal_t *s = &signals[i];
    double chips, cycles, level, whole;
    long index;
    if (!s->active) continue;
    chips = s->chip0 + s->chip_rate * t + 0.5 * s->chip_accel * t * t;
    index = (long)floor(chips);
    index %= CHIPS;
    if (index < 0) index += CHIPS;
    cycles = s->carrier0 + s->carrier_freq * t + 0.5 * s->carrier_accel * t * t;
    cycles -= floor(cycles);
    if (front_scale > 0)
      level = band_limited_level(s, chips, index);
    else
      level = (1.0 - 2.0 * s->code[index]) * data_sign(s, chips);
    whole = level * cos(2.0 * M_PI * cycles);
    value += s->amplitude * whole;
  }
  return value;
}

/* quantized sample n: bit 1 sign (1 negative), bit 0 magnitude (1 is 3) */
int mw_sig_sample(long long n) {
  double value = mw_sig_value(n);
  return ((value < 0) ? 2 : 0) | ((fabs(value) >= quant_threshold) ? 1 : 0);
}

void mw_sig_clear(void) {
  memset(signals, 0, sizeof(signals));
  front_scale = 0.0;
}

/* tracking error of channel ch against signal index at sample n, from the NCO phases that sample uses:
   carrier in cycles within half a cycle, code in chips within half a code period */
void mw_sig_error(int index, int ch, long long n, double *carrier, double *code) {
  const signal_t *s = &signals[index];
  const channel_t *c = &channels[ch];
  double t = (double)n / 16.368e6;
  double cycles = s->carrier0 + s->carrier_freq * t + 0.5 * s->carrier_accel * t * t;
  double chips = s->chip0 + s->chip_rate * t + 0.5 * s->chip_accel * t * t;
  double error = (cycles - (double)c->C) - (double)c->P / 4294967296.0;
  *carrier = error - floor(error + 0.5);
  error = chips - ((double)c->K + (double)c->F / 4294967296.0);
  *code = error - CHIPS * floor(error / CHIPS + 0.5);
}

/* samples from the synthesizer, one clock each, until an event; returns the samples used */
int mw_bank_run(long long first_sample, int max_samples, long long first_tick) {
  for (int i = 0; i < max_samples; i++) {
    int data = mw_sig_sample(first_sample + i);
    int events = mw_bank_clock(1, data, first_tick + 5ll * i, 0);
    /* the other four clocks of the sample frame, up to the first event */
    for (int k = 1; k < 5 && events == 0; k++) events = mw_bank_clock(0, 0, first_tick + 5ll * i + k, 0);
    if (events > 0) return i + 1;
  }
  return max_samples;
}

int mw_bank_event_count(void) { return event_count; }

/* code phase of a channel's next sample ahead of the dither, chips times 2^32 */
long long mw_bank_code_phase(int ch) { return ((long long)channels[ch].K << 32) | channels[ch].F; }

#ifdef __cplusplus
}
#endif
