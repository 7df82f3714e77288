#include <inttypes.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#define CORES 8
#define WORDS 8
#define HISTORY 64
#define CANDIDATES 16
#define OPS 16
#define REQUESTS 64
#define BUCKETS 65536
#define SEARCH_DEPTH 6
#define GROUP 8
#define GROUP_VALUES 64
#define RECENT 64
#define OVERWRITES 32
#define ORDER_DEPTH 6
#define WINDOW_SLACK 2
#define NEVER UINT64_MAX
#define MAX_MESSAGES 20
#define PENDING_AHEAD 3
#define IO_SOURCE 8
#define SIGHTINGS 32
#define LEAD_WRITES 12
#define LEAD_EXTRA 2

// poison value of a word no order can produce, such as an Atomic applied where its old value
// was not
#define IMPOSSIBLE 2

enum {
  OPC_READ_SHARED,
  OPC_READ_UNIQUE,
  OPC_UPGRADE,
  OPC_EVICT_CLEAN,
  OPC_EVICT_DIRTY,
  OPC_READ_UNCACHED,
  OPC_WRITE_UNCACHED,
  OPC_ATOMIC
};

enum { ST_I, ST_S, ST_E, ST_M };
enum { GNT_I, GNT_S, GNT_E };

enum { AMO_SWAP, AMO_ADD, AMO_AND, AMO_OR, AMO_XOR, AMO_MIN, AMO_MAX, AMO_MINU, AMO_MAXU };

static const char *opcode_names[] = {"ReadShared",   "ReadUnique",    "Upgrade",
                                     "EvictClean",   "EvictDirty",    "ReadUncached",
                                     "WriteUncached", "Atomic"};

typedef struct {
  uint64_t value;
  int poison;
} word_t;

typedef struct {
  word_t word;
  uint64_t added;
  uint64_t removed;
} version_t;

// a write performed inside the L2 (WriteUncached or Atomic), known once granted
typedef struct {
  int used;
  int core;
  int opcode;
  uint64_t issued;
  uint64_t data[WORDS];
  uint8_t mask[WORDS];
  int amo_op;
  int amo_size;
  int amo_word;
  int amo_half;
  uint64_t operand;
  int amo_known;
  word_t amo_old;
  unsigned absorbed;
  uint64_t absorbed_at[WORDS];
  uint64_t entered;
  uint64_t not_before[WORDS];
  int late;
} op_t;

// every value a word may hold now, and recent ones with their lifetimes. Writes
// whose order against each other is still open are kept with the values before them.
// bytes of a word written at one point of its order
typedef struct {
  uint64_t time;
  uint8_t mask;
} overwrite_t;

typedef struct {
  version_t history[HISTORY];
  int count;
  uint64_t dropped_until;
  int dropped;
  op_t group[GROUP];
  int group_count;
  word_t group_base[CANDIDATES];
  int base_count;
  overwrite_t overwrites[OVERWRITES];
  int overwrite_next;
  int overwrite_count;
} word_state_t;

// a write after its grant, kept while a read looked up before the grant may still see the line
// without it
typedef struct {
  op_t op;
  uint64_t granted;
} recent_t;

// a grant of S or E with data shows the whole line at one point of its order
typedef struct {
  uint64_t time;
  uint64_t changed_at;
  word_t words[WORDS];
} sighting_t;

// one core's place in the line's directory, as far as the ports show it
typedef struct {
  uint64_t held_since;
  uint64_t owned_since;
  uint64_t sharer_from;
  uint64_t sharer_until;
  int sharer_before;
  int evict_owned;
} sharing_t;

typedef struct line_s {
  uint64_t line;
  struct line_s *next;
  word_state_t words[WORDS];
  int l1[CORES];
  sharing_t sharing[CORES];
  int state_lost;
  unsigned undefined;
  unsigned redefined;
  uint64_t defined_at[WORDS];
  op_t ops[OPS];
  recent_t recent[RECENT];
  int recent_next;
  uint64_t recent_lost;
  int recent_dropped;
  sighting_t sightings[SIGHTINGS];
  int sighting_next;
  int sighting_count;
  uint64_t sightings_lost;
  int sightings_dropped;
  uint64_t changed_at;
} line_t;

typedef struct {
  int used;
  uint64_t line;
  uint64_t addr;
  uint64_t issued;
  int opcode;
  int op;
} request_t;

static line_t *buckets[BUCKETS];
static line_t **touched;
static int touched_count;
static int touched_size;
static request_t requests[CORES][REQUESTS];
static uint64_t now;
static int errors;
static int seed;
static int amo_enabled = 1;

// events of one line, printed when YL2_TRACE_LINE names it (hex line address)
static uint64_t trace_line = NEVER;

static void trace_words(uint64_t line, int core, const char *event, const svBitVecVal *data) {
  if (line != trace_line) return;
  printf("TRACE cycle %" PRIu64 " core %d %s", now, core, event);
  if (data)
    for (int word = 0; word < WORDS; word++)
      printf(" %08x%08x", data[2 * word + 1], data[2 * word]);
  printf("\n");
}

static void fail(int core, uint64_t addr, uint64_t expected, uint64_t seen, const char *format,
                 ...) {
  char text[256];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  errors++;
  if (errors <= MAX_MESSAGES)
    printf("ERROR seed %d cycle %" PRIu64 " core %d addr %012" PRIx64 ": %s, expected %016" PRIx64
           " seen %016" PRIx64 "\n",
           seed, now, core, addr, text, expected, seen);
}

static uint64_t initial_word(uint64_t addr) {
  return (0xC0DEull << 48) | (addr & 0xFFFFFFFFFFFFull);
}

static uint64_t word_addr(uint64_t line, int word) { return (line << 6) | ((uint64_t)word << 3); }

static int word_equal(word_t a, word_t b) {
  if (a.poison == IMPOSSIBLE || b.poison == IMPOSSIBLE) return 0;
  if (a.poison != b.poison) return 0;
  return a.poison || a.value == b.value;
}

// line table
static line_t *find_line(uint64_t line, int create) {
  unsigned index = (unsigned)((line ^ (line >> 16) ^ (line >> 32)) & (BUCKETS - 1));
  line_t *entry;
  for (entry = buckets[index]; entry; entry = entry->next)
    if (entry->line == line) return entry;
  if (!create) return NULL;

  entry = (line_t *)calloc(1, sizeof *entry);
  entry->line = line;
  for (int word = 0; word < WORDS; word++) {
    version_t *version = &entry->words[word].history[0];
    version->word.value = initial_word(word_addr(line, word));
    version->word.poison = 0;
    version->added = 0;
    version->removed = NEVER;
    entry->words[word].count = 1;
  }
  for (int core = 0; core < CORES; core++) {
    entry->sharing[core].held_since = NEVER;
    entry->sharing[core].owned_since = NEVER;
    entry->sharing[core].sharer_from = NEVER;
  }
  entry->next = buckets[index];
  buckets[index] = entry;

  if (touched_count == touched_size) {
    touched_size = touched_size ? 2 * touched_size : 1024;
    touched = (line_t **)realloc(touched, touched_size * sizeof *touched);
  }
  touched[touched_count++] = entry;
  return entry;
}

// A word whose memory value was lost to a write error is not checked until a write defines it
// again, nor by a read whose window opened before that write.
static int unchecked(const line_t *entry, int word, uint64_t from) {
  if ((entry->undefined >> word) & 1) return 1;
  return ((entry->redefined >> word) & 1) && entry->defined_at[word] + WINDOW_SLACK >= from;
}

static unsigned checked_words(const line_t *entry, uint64_t from) {
  unsigned words = 0;
  for (int word = 0; word < WORDS; word++)
    if (!unchecked(entry, word, from)) words |= 1u << word;
  return words;
}

// candidate sets
static int current_values(const word_state_t *state, word_t *out) {
  int count = 0;
  for (int i = 0; i < state->count; i++)
    if (state->history[i].removed == NEVER) out[count++] = state->history[i].word;
  return count;
}

static int window_values(const word_state_t *state, uint64_t from, word_t *out) {
  int count = 0;
  for (int i = 0; i < state->count; i++) {
    const version_t *version = &state->history[i];
    if (version->removed == NEVER || version->removed + WINDOW_SLACK >= from)
      out[count++] = version->word;
  }
  return count;
}

static void add_version(word_state_t *state, word_t word) {
  if (state->count == HISTORY) {
    int oldest = -1;
    for (int i = 0; i < state->count; i++)
      if (state->history[i].removed != NEVER &&
          (oldest < 0 || state->history[i].removed < state->history[oldest].removed))
        oldest = i;
    if (oldest < 0) {
      fail(-1, 0, 0, (uint64_t)state->count, "reference model has more current values than it keeps");
      return;
    }
    if (!state->dropped || state->history[oldest].removed > state->dropped_until)
      state->dropped_until = state->history[oldest].removed;
    state->dropped = 1;
    state->history[oldest] = state->history[--state->count];
  }
  state->history[state->count].word = word;
  state->history[state->count].added = now;
  state->history[state->count].removed = NEVER;
  state->count++;
}

// a check that needs values the history has dropped cannot decide, so it fails
static int history_lost(const word_state_t *state, uint64_t from) {
  return state->dropped && state->dropped_until + WINDOW_SLACK >= from;
}

// A full record folds its oldest entry into the next one, which takes the older time. The newer
// write then seems earlier than it was, which can only reject an order, never accept one.
static void note_overwrite(word_state_t *state, uint8_t mask) {
  overwrite_t *slot = &state->overwrites[state->overwrite_next];
  if (!mask) return;
  if (state->overwrite_count == OVERWRITES) {
    overwrite_t *next = &state->overwrites[(state->overwrite_next + 1) % OVERWRITES];
    next->time = slot->time;
    next->mask |= slot->mask;
  }
  slot->time = now;
  slot->mask = mask;
  state->overwrite_next = (state->overwrite_next + 1) % OVERWRITES;
  if (state->overwrite_count < OVERWRITES) state->overwrite_count++;
}

static void set_current(word_state_t *state, const word_t *given, int given_count) {
  word_t values[CANDIDATES];
  int count = 0;
  for (int j = 0; j < given_count && count < CANDIDATES; j++)
    if (given[j].poison != IMPOSSIBLE) values[count++] = given[j];
  for (int i = 0; i < state->count; i++) {
    version_t *version = &state->history[i];
    int keep = 0;
    if (version->removed != NEVER) continue;
    for (int j = 0; j < count; j++)
      if (word_equal(version->word, values[j])) keep = 1;
    if (!keep) version->removed = now;
  }
  for (int j = 0; j < count; j++) {
    int present = 0;
    for (int i = 0; i < state->count; i++)
      if (state->history[i].removed == NEVER && word_equal(state->history[i].word, values[j]))
        present = 1;
    if (!present) add_version(state, values[j]);
  }
}

static void group_clear(word_state_t *state) { state->group_count = 0; }

// atomic arithmetic
static uint64_t amo_compute(int operation, int size64, uint64_t old, uint64_t operand) {
  if (size64) {
    int64_t a = (int64_t)old, b = (int64_t)operand;
    switch (operation) {
      case AMO_SWAP: return operand;
      case AMO_ADD: return old + operand;
      case AMO_AND: return old & operand;
      case AMO_OR: return old | operand;
      case AMO_XOR: return old ^ operand;
      case AMO_MIN: return a < b ? old : operand;
      case AMO_MAX: return a > b ? old : operand;
      case AMO_MINU: return old < operand ? old : operand;
      case AMO_MAXU: return old > operand ? old : operand;
    }
    return old;
  }
  uint32_t x = (uint32_t)old, y = (uint32_t)operand;
  int32_t a = (int32_t)x, b = (int32_t)y;
  switch (operation) {
    case AMO_SWAP: return y;
    case AMO_ADD: return (uint32_t)(x + y);
    case AMO_AND: return x & y;
    case AMO_OR: return x | y;
    case AMO_XOR: return x ^ y;
    case AMO_MIN: return a < b ? x : y;
    case AMO_MAX: return a > b ? x : y;
    case AMO_MINU: return x < y ? x : y;
    case AMO_MAXU: return x > y ? x : y;
  }
  return x;
}

// an observation placed the write in this word, and history holds it from now on
static void place_op(op_t *op, int word) {
  if ((op->absorbed >> word) & 1) return;
  op->absorbed |= 1u << word;
  op->absorbed_at[word] = now;
}

static int op_touches(const op_t *op, int word) {
  if (op->opcode == OPC_WRITE_UNCACHED) return op->mask[word] != 0;
  return op->amo_word == word;
}

static uint8_t op_mask(const op_t *op, int word) {
  if (op->opcode == OPC_WRITE_UNCACHED) return op->mask[word];
  if (op->amo_word != word) return 0;
  return op->amo_size ? 0xFF : (uint8_t)(0x0F << (4 * op->amo_half));
}

// A granted Atomic is one read-modify-write at its place in the line's order, so it applies only
// where the word holds the old value it returned.
static word_t op_apply(const op_t *op, int word, word_t in) {
  word_t out = in;
  if (in.poison == IMPOSSIBLE) return in;
  if (op->opcode == OPC_WRITE_UNCACHED) {
    for (int byte = 0; byte < 8; byte++)
      if ((op->mask[word] >> byte) & 1) {
        uint64_t lane = 0xFFull << (8 * byte);
        out.value = (out.value & ~lane) | (op->data[word] & lane);
      }
    return out;
  }
  if (op->amo_known && word == op->amo_word && !word_equal(in, op->amo_old)) {
    out.poison = IMPOSSIBLE;
    return out;
  }
  if (in.poison) return in;
  if (op->amo_size) {
    out.value = amo_compute(op->amo_op, 1, in.value, op->operand);
  } else {
    int shift = 32 * op->amo_half;
    uint64_t half = (in.value >> shift) & 0xFFFFFFFFull;
    uint64_t result = amo_compute(op->amo_op, 0, half, op->operand) & 0xFFFFFFFFull;
    out.value = (in.value & ~(0xFFFFFFFFull << shift)) | (result << shift);
  }
  return out;
}

// search for an order of pending L2 writes that turns a base value into the one seen
static int search_depth(word_t value, int word, op_t **ops, int count, unsigned used, int depth,
                        word_t target, unsigned *found) {
  if (depth == 0) {
    if (word_equal(value, target)) {
      *found = used;
      return 1;
    }
    return 0;
  }
  for (int i = 0; i < count; i++) {
    if ((used >> i) & 1) continue;
    if (search_depth(op_apply(ops[i], word, value), word, ops, count, used | (1u << i), depth - 1,
                     target, found))
      return 1;
  }
  return 0;
}

static int reachable_from(const word_t *bases, int base_count, int word, op_t **ops, int count,
                          word_t target, unsigned *found, int *base) {
  int limit = count < SEARCH_DEPTH ? count : SEARCH_DEPTH;
  for (int depth = 0; depth <= limit; depth++)
    for (int b = 0; b < base_count; b++)
      if (search_depth(bases[b], word, ops, count, 0, depth, target, found)) {
        *base = b;
        return 1;
      }
  return 0;
}

static int reachable(const word_t *bases, int base_count, int word, op_t **ops, int count,
                     word_t target, unsigned *found) {
  int base;
  return reachable_from(bases, base_count, word, ops, count, target, found, &base);
}

// Every order of the open writes that respects grant-before-issue, applied to every base. The
// orders are walked by the set of writes applied so far, keeping each distinct value once.
static int group_values(const word_state_t *state, int word, word_t *out) {
  static word_t values[1 << GROUP][GROUP_VALUES];
  static int counts[1 << GROUP];
  unsigned full = (1u << state->group_count) - 1;
  int out_count = 0;

  for (unsigned used = 0; used <= full; used++) counts[used] = 0;
  for (int b = 0; b < state->base_count && counts[0] < GROUP_VALUES; b++)
    values[0][counts[0]++] = state->group_base[b];
  for (unsigned used = 0; used < full; used++)
    for (int i = 0; i < state->group_count; i++) {
      unsigned next = used | (1u << i);
      int allowed = 1;
      if ((used >> i) & 1) continue;
      for (int j = 0; j < state->group_count; j++)
        if (j != i && !((used >> j) & 1) && state->group[j].entered < state->group[i].issued)
          allowed = 0;
      if (!allowed) continue;
      for (int k = 0; k < counts[used]; k++) {
        word_t value = op_apply(&state->group[i], word, values[used][k]);
        int present = value.poison == IMPOSSIBLE;
        for (int m = 0; m < counts[next] && !present; m++)
          present = word_equal(values[next][m], value);
        if (!present && counts[next] < GROUP_VALUES) values[next][counts[next]++] = value;
      }
    }
  for (int k = 0; k < counts[full] && out_count < CANDIDATES; k++) out[out_count++] = values[full][k];
  return out_count;
}

static int pending_ops(line_t *entry, int word, const op_t *self, op_t **out) {
  int count = 0;
  for (int i = 0; i < OPS; i++) {
    op_t *op = &entry->ops[i];
    if (!op->used || op == self || op->late || !op_touches(op, word)) continue;
    if ((op->absorbed >> word) & 1) continue;
    out[count++] = op;
  }
  return count;
}

static void words_of(const svBitVecVal *data, int poison, word_t *out) {
  for (int word = 0; word < WORDS; word++) {
    out[word].value = ((uint64_t)data[2 * word + 1] << 32) | data[2 * word];
    out[word].poison = (poison >> (word / 4)) & 1;
  }
}

static void show_word(const line_t *entry, int word) {
  const word_state_t *state = &entry->words[word];
  if (errors > MAX_MESSAGES) return;
  for (int i = 0; i < state->count; i++) {
    const version_t *version = &state->history[i];
    if (version->removed == NEVER)
      printf("  value %016" PRIx64 " poison %d since %" PRIu64 "\n", version->word.value,
             version->word.poison, version->added);
    else
      printf("  value %016" PRIx64 " poison %d from %" PRIu64 " to %" PRIu64 "\n",
             version->word.value, version->word.poison, version->added, version->removed);
  }
  for (int i = 0; i < state->group_count; i++)
    printf("  open write %s by core %d issued %" PRIu64 " granted %" PRIu64 " data %016" PRIx64
           " mask %02x\n",
           opcode_names[state->group[i].opcode], state->group[i].core, state->group[i].issued,
           state->group[i].entered, state->group[i].data[word], state->group[i].mask[word]);
  for (int i = 0; i < state->base_count && state->group_count; i++)
    printf("  before the open writes %016" PRIx64 "\n", state->group_base[i].value);
  for (int i = 0; i < OPS; i++) {
    const op_t *op = &entry->ops[i];
    if (!op->used || !op_touches(op, word)) continue;
    printf("  write in flight %s by core %d issued %" PRIu64 "%s data %016" PRIx64 " mask %02x\n",
           opcode_names[op->opcode], op->core, op->issued,
           ((op->absorbed >> word) & 1) ? " (placed)" : "",
           op->opcode == OPC_ATOMIC ? op->operand : op->data[word], op_mask(op, word));
  }
}

static void note_absent(line_t *entry, int word, word_t seen, uint8_t bytes, uint64_t point);

// orders with writes granted late, in yl2_ref_io.c
static int reorder_reachable(line_t *entry, int word, const op_t *self, word_t target,
                             uint8_t bytes, unsigned *found, op_t **ops, int *group_count);
static int reorder_observed(line_t *entry, int word, word_t seen);
static int hidden_reachable(line_t *entry, int word, const word_t *bases, int base_count,
                            word_t target, uint8_t bytes, int absorb);

// A line write is performed whole at one point. It lies after an observation that shows some
// byte of it absent which no write since its issue and no other write in flight can have covered.
static int shown_absent(const line_t *entry, const op_t *op, const word_t *seen) {
  if (op->opcode != OPC_WRITE_UNCACHED) return 0;
  for (int word = 0; word < WORDS; word++) {
    const word_state_t *state = &entry->words[word];
    uint8_t covered = 0;
    uint8_t keep;
    if (!op_touches(op, word) || ((op->absorbed >> word) & 1) || seen[word].poison) continue;
    if (unchecked(entry, word, now)) continue;
    for (int k = 0; k < state->overwrite_count; k++) {
      int index = (state->overwrite_next + OVERWRITES - 1 - k) % OVERWRITES;
      if (state->overwrites[index].time < op->issued) break;
      covered |= state->overwrites[index].mask;
    }
    for (int i = 0; i < OPS; i++) {
      const op_t *other = &entry->ops[i];
      if (other->used && other != op && !((other->absorbed >> word) & 1))
        covered |= op_mask(other, word);
    }
    keep = op->mask[word] & (uint8_t)~covered;
    for (int byte = 0; byte < 8; byte++)
      if (((keep >> byte) & 1) && (((seen[word].value ^ op->data[word]) >> (8 * byte)) & 0xFF))
        return 1;
  }
  return 0;
}

// Bytes of a line write that a grant shows absent lie under line writes that may follow it:
// those granted after its issue and those this grant places. Stores, Atomics and older writes
// do not count, so a write lost in one word is still found.
static int covered_after(const line_t *entry, int word, const op_t *write, word_t seen) {
  uint8_t covered = 0;
  uint8_t differ = 0;
  if (seen.poison) return 0;
  for (int i = 0; i < RECENT; i++) {
    const recent_t *recent = &entry->recent[i];
    if (recent->op.used && recent->op.opcode == OPC_WRITE_UNCACHED &&
        recent->granted > write->issued)
      covered |= recent->op.mask[word];
  }
  for (int i = 0; i < OPS; i++) {
    const op_t *other = &entry->ops[i];
    if (other->used && other != write && other->opcode == OPC_WRITE_UNCACHED &&
        ((other->absorbed >> word) & 1) && other->absorbed_at[word] == now)
      covered |= other->mask[word];
  }
  for (int byte = 0; byte < 8; byte++)
    if (((seen.value ^ write->data[word]) >> (8 * byte)) & 0xFF) differ |= (uint8_t)(1u << byte);
  return (differ & write->mask[word] & (uint8_t)~covered) == 0;
}

static void record_sighting(line_t *entry, const word_t *seen) {
  sighting_t *slot = &entry->sightings[entry->sighting_next];
  if (entry->sighting_count == SIGHTINGS) {
    if (!entry->sightings_dropped || slot->time > entry->sightings_lost)
      entry->sightings_lost = slot->time;
    entry->sightings_dropped = 1;
  } else {
    entry->sighting_count++;
  }
  slot->time = now;
  slot->changed_at = entry->changed_at;
  memcpy(slot->words, seen, sizeof slot->words);
  entry->sighting_next = (entry->sighting_next + 1) % SIGHTINGS;
}

// the requester became a sharer, so the data is the latest in the line's order
static void observe_coherent(line_t *entry, int core, const word_t *seen, const char *what) {
  // writes this observation shows absent are not searched for in any word
  for (int i = 0; i < OPS; i++)
    entry->ops[i].late = entry->ops[i].used && shown_absent(entry, &entry->ops[i], seen);

  for (int word = 0; word < WORDS; word++) {
    word_state_t *state = &entry->words[word];
    word_t bases[HISTORY];
    op_t *ops[OPS];
    unsigned found = 0;
    int base_count = current_values(state, bases);
    int count = pending_ops(entry, word, NULL, ops);

    int base = 0;
    if (unchecked(entry, word, now)) continue;
    if (!reachable_from(bases, base_count, word, ops, count, seen[word], &found, &base)) {
      if (reorder_observed(entry, word, seen[word])) continue;
      if (hidden_reachable(entry, word, bases, base_count, seen[word], 0xFF, 1)) {
        group_clear(state);
        set_current(state, &seen[word], 1);
        continue;
      }
      if (seen[word].poison != bases[0].poison)
        fail(core, word_addr(entry->line, word), (uint64_t)bases[0].poison,
             (uint64_t)seen[word].poison, "%s data poison wrong", what);
      else
        fail(core, word_addr(entry->line, word), bases[0].value, seen[word].value,
             "%s data not the latest (%d candidates, %d pending writes)", what, base_count, count);
      show_word(entry, word);
      continue;
    }
    group_clear(state);
    if (found) {
      state->group_base[0] = bases[base];
      state->base_count = 1;
    }
    for (int i = 0; i < count; i++)
      if ((found >> i) & 1) {
        place_op(ops[i], word);
        note_overwrite(state, op_mask(ops[i], word));
        if (state->group_count < GROUP) {
          state->group[state->group_count] = *ops[i];
          state->group[state->group_count++].entered = now;
        }
      }
    set_current(state, &seen[word], 1);
  }

  // A line write is performed whole, so one placed in some word before this grant is also
  // inside the other words it touches. Its grant may reach the core after this one. In those
  // words its bytes either held its value already or were covered by a later write.
  for (int i = 0; i < OPS; i++) {
    op_t *op = &entry->ops[i];
    if (!op->used || op->opcode != OPC_WRITE_UNCACHED || !op->absorbed || op->late) continue;
    for (int word = 0; word < WORDS; word++)
      if (op_touches(op, word) && !((op->absorbed >> word) & 1) && !unchecked(entry, word, now) &&
          (word_equal(op_apply(op, word, seen[word]), seen[word]) ||
           covered_after(entry, word, op, seen[word])))
        place_op(op, word);
  }

  // later writes must snoop this requester, so every write recorded so far came before
  for (int word = 0; word < WORDS; word++) note_absent(entry, word, seen[word], 0xFF, now);
  for (int i = 0; i < OPS; i++) entry->ops[i].late = 0;
  record_sighting(entry, seen);
}

// A read that does not make the requester a sharer is looked up at one point T between its
// issue and its grant. It sees every write granted before T, plus any writes in flight at T in
// any order, and the whole line comes from the same T and order.
typedef struct {
  const op_t *op;
  uint64_t issued;
  uint64_t granted;
  uint64_t point;
} flight_t;

static int values_at(const word_state_t *state, uint64_t t, word_t *out) {
  int count = 0;
  for (int i = 0; i < state->count && count < CANDIDATES; i++) {
    const version_t *version = &state->history[i];
    // a value seen by a grant and overwritten by a store in the same cycle held at that point
    if (version->added <= t &&
        (version->removed == NEVER || version->removed > t ||
         (version->removed == t && version->added == t)))
      out[count++] = version->word;
  }
  return count;
}

// a write placed by an observation after the point is still in flight there
static int flight_touches(const flight_t *flight, int word) {
  return op_touches(flight->op, word) &&
         (!((flight->op->absorbed >> word) & 1) || flight->op->absorbed_at[word] > flight->point);
}

// a memory copy taken at one point, and the writes of the line around it
typedef struct {
  const line_t *entry;
  uint64_t point;
  const flight_t *all;
  int all_count;
  int undecided;
} copy_t;

static int lead_search(word_t value, int word, const flight_t **writes, int count, unsigned used,
                       unsigned need, int depth, word_t target) {
  if ((used & need) == need && word_equal(value, target)) return 1;
  if (depth == 0) return 0;
  for (int i = 0; i < count; i++) {
    int allowed = 1;
    if ((used >> i) & 1) continue;
    for (int j = 0; j < count; j++)
      if (j != i && !((used >> j) & 1) && writes[j]->granted < writes[i]->issued) allowed = 0;
    if (!allowed) continue;
    if (lead_search(op_apply(writes[i]->op, word, value), word, writes, count, used | (1u << i),
                    need, depth - 1, target))
      return 1;
  }
  return 0;
}

// The writes performed after the copy's point must turn it into the line that the next grant of
// S or E showed, unless a store or another change outside those writes came between. A write
// granted by then, or placed by that grant, is among them.
static int copy_leads_on(copy_t *copy, const flight_t *flights, int flight_count, unsigned used,
                         const word_t *seen, unsigned words) {
  const line_t *entry = copy->entry;
  const sighting_t *next = NULL;
  uint64_t t = copy->point;

  if (entry->sightings_dropped && entry->sightings_lost > t) {
    copy->undecided = 1;
    return 0;
  }
  for (int i = 0; i < entry->sighting_count; i++) {
    const sighting_t *sighting = &entry->sightings[i];
    if (sighting->time > t && (!next || sighting->time < next->time)) next = sighting;
  }
  if (!next || next->changed_at >= t) return 1;

  for (int word = 0; word < WORDS; word++) {
    const flight_t *writes[LEAD_WRITES];
    unsigned need = 0;
    int count = 0;
    int depth;
    if (!((words >> word) & 1)) continue;
    for (int k = 0; k < copy->all_count; k++) {
      const flight_t *write = &copy->all[k];
      const op_t *op = write->op;
      int placed = (op->absorbed >> word) & 1;
      int before = 0;
      if (!op_touches(op, word) || write->issued > next->time) continue;
      if (write->granted != NEVER && write->granted <= t) continue;
      if (placed && op->absorbed_at[word] <= t) continue;
      for (int f = 0; f < flight_count; f++)
        if (((used >> f) & 1) && flights[f].op == op) before = 1;
      if (before) continue;
      if (count == LEAD_WRITES) {
        copy->undecided = 1;
        return 0;
      }
      if (write->granted <= next->time || (placed && op->absorbed_at[word] <= next->time))
        need |= 1u << count;
      writes[count++] = write;
    }
    depth = __builtin_popcount(need) + LEAD_EXTRA;
    if (depth > count) depth = count;
    if (depth > ORDER_DEPTH + LEAD_EXTRA) {
      copy->undecided = 1;
      return 0;
    }
    if (!lead_search(seen[word], word, writes, count, 0, need, depth, next->words[word])) return 0;
  }
  return 1;
}

static int order_matches(word_t sets[WORDS][CANDIDATES], const int *counts, const word_t *seen,
                         unsigned words, const flight_t *flights, int flight_count, unsigned used,
                         int depth, copy_t *copy) {
  unsigned unmatched = 0;
  for (int word = 0; word < WORDS; word++) {
    int match = 0;
    int reachable_later = 0;
    if (!((words >> word) & 1)) continue;
    for (int k = 0; k < counts[word] && !match; k++) match = word_equal(sets[word][k], seen[word]);
    if (match) continue;
    unmatched |= 1u << word;
    for (int f = 0; f < flight_count; f++)
      if (!((used >> f) & 1) && flight_touches(&flights[f], word)) reachable_later = 1;
    if (!reachable_later || depth == 0) return 0;
  }
  if (!unmatched)
    return !copy || copy_leads_on(copy, flights, flight_count, used, seen, words);

  // a write left out is simply placed after the read, so only writes to unmatched words are tried
  for (int f = 0; f < flight_count; f++) {
    word_t next[WORDS][CANDIDATES];
    int next_counts[WORDS];
    int useful = 0;
    if ((used >> f) & 1) continue;
    for (int word = 0; word < WORDS; word++)
      if (((unmatched >> word) & 1) && flight_touches(&flights[f], word)) useful = 1;
    if (!useful) continue;
    for (int word = 0; word < WORDS; word++) {
      next_counts[word] = counts[word];
      for (int k = 0; k < counts[word]; k++)
        next[word][k] = flight_touches(&flights[f], word)
                            ? op_apply(flights[f].op, word, sets[word][k])
                            : sets[word][k];
    }
    if (order_matches(next, next_counts, seen, words, flights, flight_count, used | (1u << f),
                      depth - 1, copy))
      return 1;
  }
  return 0;
}

// writes in flight during the window: pending ones and those granted since it opened
static int window_flights(line_t *entry, uint64_t from, const op_t *self, flight_t *out) {
  int count = 0;
  if (entry->recent_dropped && entry->recent_lost >= from)
    fail(-1, entry->line << 6, from, entry->recent_lost,
         "reference model dropped a write granted inside a read's window");
  for (int i = 0; i < OPS && count < OPS + RECENT; i++) {
    op_t *op = &entry->ops[i];
    if (!op->used || op == self) continue;
    out[count].op = op;
    out[count].issued = op->issued;
    out[count++].granted = NEVER;
  }
  for (int i = 0; i < RECENT && count < OPS + RECENT; i++) {
    recent_t *recent = &entry->recent[i];
    if (!recent->op.used || recent->granted < from) continue;
    if (self && recent->op.core == self->core && recent->op.issued == self->issued) continue;
    out[count].op = &recent->op;
    out[count].issued = recent->op.issued;
    out[count++].granted = recent->granted;
  }
  return count;
}

// Some point of the window and some order of the writes in flight there give the words asked.
// With copy set the words are a memory copy, which must also lead on to the next grant that
// showed the line, and undecided is set where the model's records or limits stopped that check.
static int window_matches(line_t *entry, uint64_t from, const op_t *self, const word_t *seen,
                          unsigned words, int copy, int *undecided) {
  flight_t all[OPS + RECENT];
  int all_count = window_flights(entry, from, self, all);
  uint64_t points[4 * (HISTORY * WORDS + OPS + RECENT) + 1];
  int point_count = 0;

  // the state changes only at history edges, issues and grants
  points[point_count++] = from;
  for (int word = 0; word < WORDS; word++)
    for (int i = 0; i < entry->words[word].count; i++) {
      const version_t *version = &entry->words[word].history[i];
      if (version->added > from && version->added <= now) points[point_count++] = version->added;
      if (version->removed != NEVER && version->removed > from && version->removed <= now)
        points[point_count++] = version->removed;
    }
  for (int f = 0; f < all_count; f++) {
    if (all[f].issued > from && all[f].issued <= now) points[point_count++] = all[f].issued;
    if (all[f].granted != NEVER && all[f].granted > from) points[point_count++] = all[f].granted;
  }

  for (int p = 0; p < point_count; p++) {
    uint64_t t = points[p];
    flight_t flights[OPS + RECENT];
    int flight_count = 0;
    word_t sets[WORDS][CANDIDATES];
    int counts[WORDS];
    int repeated = 0;
    int matched;
    copy_t around = {entry, t, all, all_count, 0};

    for (int q = 0; q < p; q++) repeated |= points[q] == t;
    if (repeated) continue;
    for (int f = 0; f < all_count; f++)
      if (all[f].issued <= t && (all[f].granted == NEVER || all[f].granted > t)) {
        flights[flight_count] = all[f];
        flights[flight_count++].point = t;
      }
    for (int word = 0; word < WORDS; word++) counts[word] = values_at(&entry->words[word], t, sets[word]);
    matched = order_matches(sets, counts, seen, words, flights, flight_count, 0,
                            flight_count < ORDER_DEPTH ? flight_count : ORDER_DEPTH,
                            copy ? &around : NULL);
    if (undecided) *undecided |= around.undecided;
    if (matched) return 1;
  }
  return 0;
}

// an open I/O write performed before writes that later covered some of its bytes
static int window_hidden(line_t *entry, int word, uint64_t from, word_t seen) {
  word_t bases[HISTORY];
  int base_count = window_values(&entry->words[word], from, bases);
  return hidden_reachable(entry, word, bases, base_count, seen, 0xFF, 0);
}

static void observe_window(line_t *entry, int core, uint64_t from, const op_t *self,
                           const word_t *seen, const char *what) {
  unsigned alone = 0;
  unsigned words = checked_words(entry, from);
  if (!words) return;
  for (int word = 0; word < WORDS; word++)
    if (((words >> word) & 1) && history_lost(&entry->words[word], from)) {
      fail(core, word_addr(entry->line, word), from, entry->words[word].dropped_until,
           "%s: reference model dropped values inside the read's window", what);
      return;
    }
  if (window_matches(entry, from, self, seen, words, 0, NULL)) return;

  // a word no point explains, or the words come from different points
  for (int word = 0; word < WORDS; word++) {
    if (!((words >> word) & 1)) continue;
    if (window_matches(entry, from, self, seen, 1u << word, 0, NULL)) {
      alone |= 1u << word;
    } else if (!reorder_reachable(entry, word, self, seen[word], 0xFF, NULL, NULL, NULL) &&
               !window_hidden(entry, word, from, seen[word])) {
      word_t expected[HISTORY];
      current_values(&entry->words[word], expected);
      fail(core, word_addr(entry->line, word), expected[0].value, seen[word].value,
           "%s data outside its window%s", what,
           seen[word].poison != expected[0].poison ? " (poison)" : "");
      show_word(entry, word);
      return;
    }
  }
  if (alone == words) {
    fail(core, entry->line << 6, 0, 0, "%s words from different points of the line's order", what);
    for (int word = 0; word < WORDS && errors <= MAX_MESSAGES; word++) {
      printf("  word %d seen %016" PRIx64 " poison %d\n", word, seen[word].value, seen[word].poison);
      show_word(entry, word);
    }
  }
}

// a granted write is kept while a read looked up before its grant may still see the line without it
static void record_recent(line_t *entry, const op_t *granted) {
  recent_t *recent = &entry->recent[entry->recent_next];
  if (recent->op.used) {
    if (!entry->recent_dropped || recent->granted > entry->recent_lost)
      entry->recent_lost = recent->granted;
    entry->recent_dropped = 1;
  }
  recent->op = *granted;
  recent->granted = now;
  entry->recent_next = (entry->recent_next + 1) % RECENT;
}

// Enters a granted write into the open group of one word and returns every value its orders
// give. A write may come before open writes that were granted after it was issued.
static int group_enter(word_state_t *state, int word, const op_t *write, word_t *next) {
  word_t current[HISTORY];
  int count = current_values(state, current);
  int next_count = 0;
  int open = 0;

  for (int i = 0; i < state->group_count; i++)
    if (state->group[i].entered > write->issued) open = 1;
  if (!open || state->group_count == GROUP) {
    state->group_count = 0;
    state->base_count = count < CANDIDATES ? count : CANDIDATES;
    for (int i = 0; i < state->base_count; i++) state->group_base[i] = current[i];
  }
  state->group[state->group_count] = *write;
  state->group[state->group_count++].entered = now;
  next_count = group_values(state, word, next);

  // values the group cannot rebuild (an I/O write hidden by later writes) take this one last
  if (open)
    for (int i = 0; i < count && next_count < CANDIDATES; i++) {
      word_t value = op_apply(write, word, current[i]);
      int present = value.poison == IMPOSSIBLE;
      for (int j = 0; j < next_count; j++) present |= word_equal(next[j], value);
      if (!present) next[next_count++] = value;
    }
  return next_count;
}

static void define_word(line_t *entry, int word, word_t value) {
  word_state_t *state = &entry->words[word];
  if (!((entry->undefined >> word) & 1)) return;
  note_overwrite(state, 0xFF);
  group_clear(state);
  state->base_count = 0;
  set_current(state, &value, 1);
  entry->undefined &= ~(1u << word);
  entry->redefined |= 1u << word;
  entry->defined_at[word] = now;
}

// A line write that covers a whole undefined word gives it a value again, unless another write
// of that word is in flight or was granted after this one's issue and so may lie after it.
static void define_words(line_t *entry, const op_t *write) {
  if (write->opcode != OPC_WRITE_UNCACHED) return;
  for (int word = 0; word < WORDS; word++) {
    int open = 0;
    word_t value = {write->data[word], 0};
    if (!((entry->undefined >> word) & 1) || write->mask[word] != 0xFF) continue;
    for (int i = 0; i < OPS; i++) {
      const op_t *other = &entry->ops[i];
      if (other->used && other != write && op_touches(other, word))
        open = 1;
    }
    for (int i = 0; i < RECENT; i++) {
      const recent_t *recent = &entry->recent[i];
      if (recent->op.used && !(recent->op.core == write->core && recent->op.issued == write->issued) &&
          recent->granted > write->issued && op_touches(&recent->op, word))
        open = 1;
    }
    if (!open) define_word(entry, word, value);
  }
}

// an L2 write granted: its effect enters every word no observation has placed yet
static void commit_op(line_t *entry, const op_t *granted) {
  record_recent(entry, granted);
  for (int word = 0; word < WORDS; word++) {
    word_state_t *state = &entry->words[word];
    word_t next[2 * HISTORY];
    int next_count;
    if (!op_touches(granted, word) || ((granted->absorbed >> word) & 1)) continue;
    if ((entry->undefined >> word) & 1) continue;
    note_overwrite(state, op_mask(granted, word));
    next_count = group_enter(state, word, granted, next);
    set_current(state, next, next_count);
  }
  define_words(entry, granted);
}

// An I/O write seen absent at a point was performed after it, so bytes that writes before
// that point overwrote cannot hide it later.
static void note_absent(line_t *entry, int word, word_t seen, uint8_t bytes, uint64_t point) {
  word_state_t *state = &entry->words[word];
  if (seen.poison || unchecked(entry, word, point)) return;
  for (int slot = 0; slot < OPS; slot++) {
    op_t *op = &entry->ops[slot];
    uint64_t since;
    uint8_t hidden = 0;
    uint8_t keep;
    if (!op->used || op->opcode != OPC_WRITE_UNCACHED || !op_touches(op, word)) continue;
    if ((op->absorbed >> word) & 1) continue;
    since = op->not_before[word] > op->issued ? op->not_before[word] : op->issued;
    for (int k = 0; k < state->overwrite_count; k++) {
      int index = (state->overwrite_next + OVERWRITES - 1 - k) % OVERWRITES;
      if (state->overwrites[index].time <= since) break;
      hidden |= state->overwrites[index].mask;
    }
    keep = op->mask[word] & (uint8_t)~hidden & bytes;
    for (int byte = 0; byte < 8; byte++) {
      uint64_t lane = 0xFFull << (8 * byte);
      if (((keep >> byte) & 1) && ((seen.value ^ op->data[word]) & lane)) {
        if (point > op->not_before[word]) op->not_before[word] = point;
        break;
      }
    }
  }
}

// An Atomic may lie ahead of a WriteUncached granted after it was issued whose mask covers every
// byte the Atomic changed. Reads after that write cannot tell, so the word must only have held
// the old value just before the write entered it.
static int covered_by_later_write(const line_t *entry, int word, const op_t *atomic, word_t old,
                                  word_t result) {
  const word_state_t *state = &entry->words[word];
  uint8_t changed = 0;

  if (old.poison || result.poison) return 0;
  for (int byte = 0; byte < 8; byte++)
    if (((old.value ^ result.value) >> (8 * byte)) & 0xFF) changed |= (uint8_t)(1u << byte);

  for (int i = 0; i < RECENT; i++) {
    const recent_t *recent = &entry->recent[i];
    const op_t *write = &recent->op;
    uint64_t entered;
    word_t after;
    int held_before = 0;
    int held_after = 0;
    if (!write->used || write->opcode != OPC_WRITE_UNCACHED) continue;
    if (recent->granted <= atomic->issued) continue;
    if ((write->mask[word] & changed) != changed) continue;
    entered = ((write->absorbed >> word) & 1) ? write->absorbed_at[word] : recent->granted;
    if (entered <= atomic->issued) continue;

    after = op_apply(write, word, old);
    for (int k = 0; k < state->count; k++) {
      const version_t *version = &state->history[k];
      int live_at_entry = version->removed == NEVER || version->removed >= entered;
      if (version->added < entered && live_at_entry && word_equal(version->word, old))
        held_before = 1;
      if (version->added <= entered && live_at_entry && word_equal(version->word, after))
        held_after = 1;
    }
    if (held_before && held_after) return 1;
  }
  return 0;
}

// A granted Atomic enters its word as a read-modify-write that applies only where the word holds
// the old value it returned. Writes still in flight that this old value shows are placed ahead
// of it.
static void commit_atomic(line_t *entry, int core, op_t *atomic, const word_t *old) {
  int word = atomic->amo_word;
  word_state_t *state = &entry->words[word];
  word_t next[2 * HISTORY];
  int next_count;
  word_state_t saved;
  op_t *pending[OPS];
  int pending_count;
  word_t result;

  atomic->amo_known = 1;
  atomic->amo_old = old[word];
  record_recent(entry, atomic);
  if ((atomic->absorbed >> word) & 1) return;
  if ((entry->undefined >> word) & 1) return;

  // An Atomic that leaves its word unchanged is only a read, and observations granted before it
  // may lie after it in the order.
  result = op_apply(atomic, word, old[word]);
  if (word_equal(result, old[word])) return;
  note_overwrite(state, op_mask(atomic, word));

  // The word held the old value at the Atomic's place and its result right after it, which a read
  // in flight may have seen even where the writes around it were placed only now. A write
  // granted earlier can still lie after the Atomic, because the Atomic's grant may wait at its
  // core port after the bank looked it up.
  saved = *state;
  next_count = group_enter(state, word, atomic, next);
  if (next_count) {
    set_current(state, &old[word], 1);
    set_current(state, &result, 1);
    set_current(state, next, next_count);
    return;
  }

  // pending writes ahead of it, fewest first
  pending_count = pending_ops(entry, word, atomic, pending);
  for (int size = 1; size <= PENDING_AHEAD && size <= pending_count; size++)
    for (unsigned subset = 1; subset < (1u << pending_count); subset++) {
      if (__builtin_popcount(subset) != size) continue;
      *state = saved;
      for (int i = 0; i < pending_count; i++)
        if ((subset >> i) & 1) {
          word_t unused[2 * HISTORY];
          group_enter(state, word, pending[i], unused);
        }
      next_count = group_enter(state, word, atomic, next);
      if (!next_count) continue;
      for (int i = 0; i < pending_count; i++)
        if ((subset >> i) & 1) {
          place_op(pending[i], word);
          note_overwrite(state, op_mask(pending[i], word));
        }
      set_current(state, &old[word], 1);
      set_current(state, &result, 1);
      set_current(state, next, next_count);
      return;
    }

  // an open I/O write partly hidden by later writes, or a write granted long after it was
  // performed, may explain the old value
  *state = saved;
  {
    word_t bases[HISTORY];
    int base_count = current_values(state, bases);
    if (reorder_observed(entry, word, old[word]) ||
        hidden_reachable(entry, word, bases, base_count, old[word], 0xFF, 1)) {
      group_clear(state);
      state->base_count = 1;
      state->group_base[0] = old[word];
      state->group[state->group_count] = *atomic;
      state->group[state->group_count++].entered = now;
      set_current(state, &old[word], 1);
      set_current(state, &result, 1);
      return;
    }
  }

  // its result was overwritten before any observation of the word, which keeps its values
  if (covered_by_later_write(entry, word, atomic, old[word], result)) {
    place_op(atomic, word);
    return;
  }

  {
    word_t bases[HISTORY];
    current_values(state, bases);
    fail(core, word_addr(entry->line, word), bases[0].value, old[word].value,
         "Atomic old value fits no order of the line's writes, so an update was lost or misplaced");
  }
  show_word(entry, word);
  group_clear(state);
  set_current(state, &result, 1);
}

static request_t *find_request(int core, uint64_t line) {
  for (int i = 0; i < REQUESTS; i++)
    if (requests[core][i].used && requests[core][i].line == line) return &requests[core][i];
  return NULL;
}

#include "yl2_ref_dir.c"

// called from the testbench, which may build this file as C++
#ifdef __cplusplus
extern "C" {
#endif

void yl2_ref_init(int seed_value, int amo_en) {
  for (int i = 0; i < BUCKETS; i++) {
    line_t *entry = buckets[i];
    while (entry) {
      line_t *next = entry->next;
      free(entry);
      entry = next;
    }
    buckets[i] = NULL;
  }
  touched_count = 0;
  memset(requests, 0, sizeof requests);
  errors = 0;
  now = 0;
  seed = seed_value;
  amo_enabled = amo_en;
  if (getenv("YL2_TRACE_LINE")) trace_line = strtoull(getenv("YL2_TRACE_LINE"), NULL, 16);
}

void yl2_ref_cycle(long long cycle) { now = (uint64_t)cycle; }

int yl2_ref_errors(void) { return errors; }

void yl2_ref_fail(int core, long long addr, const char *text) {
  fail(core, (uint64_t)addr, 0, 0, "%s", text);
}

int yl2_ref_l1_state(int core, long long line) {
  line_t *entry = find_line((uint64_t)line, 0);
  return entry ? entry->l1[core] : ST_I;
}

int yl2_ref_line_count(void) { return touched_count; }

long long yl2_ref_line_at(int index) {
  if (index < 0 || index >= touched_count) return 0;
  return (long long)touched[index]->line;
}

void yl2_ref_issue(int core, int opcode, long long addr_in, const svBitVecVal *data,
                   const svBitVecVal *mask, int amo_op, int amo_size) {
  uint64_t addr = (uint64_t)addr_in & 0xFFFFFFFFFFFFull;
  uint64_t line = addr >> 6;
  line_t *entry = find_line(line, 1);
  request_t *request = NULL;

  if (find_request(core, line)) {
    fail(core, addr, 0, (uint64_t)opcode, "second request to a line with one outstanding");
    return;
  }
  for (int i = 0; i < REQUESTS; i++)
    if (!requests[core][i].used) {
      request = &requests[core][i];
      break;
    }
  if (!request) {
    fail(core, addr, 0, 0, "reference model request table full");
    return;
  }
  {
    char event[64];
    snprintf(event, sizeof event, "issue %s", opcode_names[opcode & 7]);
    trace_words(line, core, event, opcode == OPC_WRITE_UNCACHED || opcode == OPC_ATOMIC ? data : NULL);
  }
  request->used = 1;
  request->line = line;
  request->addr = addr;
  request->issued = now;
  request->opcode = opcode;
  request->op = -1;

  dir_issue(entry, core, opcode);
  if (opcode == OPC_EVICT_CLEAN || opcode == OPC_EVICT_DIRTY) entry->l1[core] = ST_I;

  if (opcode == OPC_WRITE_UNCACHED || opcode == OPC_ATOMIC) {
    op_t *op = NULL;
    int slot;
    for (slot = 0; slot < OPS; slot++)
      if (!entry->ops[slot].used) {
        op = &entry->ops[slot];
        break;
      }
    if (!op) {
      fail(core, addr, 0, 0, "reference model op table full");
      return;
    }
    memset(op, 0, sizeof *op);
    op->used = 1;
    op->core = core;
    op->opcode = opcode;
    op->issued = now;
    request->op = slot;
    if (opcode == OPC_WRITE_UNCACHED) {
      for (int word = 0; word < WORDS; word++) {
        op->data[word] = ((uint64_t)data[2 * word + 1] << 32) | data[2 * word];
        op->mask[word] = (uint8_t)((mask[word / 4] >> (8 * (word % 4))) & 0xFF);
      }
    } else {
      int offset = (int)(addr & 63);
      op->amo_op = amo_op;
      op->amo_size = amo_size;
      op->amo_word = offset / 8;
      op->amo_half = (offset / 4) & 1;
      if (amo_size)
        op->operand = ((uint64_t)data[offset / 4 + 1] << 32) | data[offset / 4];
      else
        op->operand = data[offset / 4];
      if (!amo_enabled) {
        /* no ALU, so the Atomic never takes effect and keeps no slot */
        op->used = 0;
        request->op = -1;
      }
    }
  }
}

void yl2_ref_grant(int core, long long line_in, int opcode, int state, int has_data, int error,
                   const svBitVecVal *data, int poison) {
  uint64_t line = (uint64_t)line_in;
  uint64_t addr = line << 6;
  line_t *entry = find_line(line, 1);
  request_t *request = find_request(core, line);
  word_t seen[WORDS];
  int request_opcode;
  const char *name;

  if (!request) {
    fail(core, addr, 0, (uint64_t)opcode, "grant with no outstanding request");
    return;
  }
  request_opcode = request->opcode;
  name = opcode_names[request_opcode & 7];
  {
    char event[64];
    snprintf(event, sizeof event, "grant %s state %d", name, state);
    trace_words(line, core, event, has_data ? data : NULL);
  }
  if (opcode != request_opcode)
    fail(core, addr, (uint64_t)request_opcode, (uint64_t)opcode, "grant opcode wrong");
  if (has_data) words_of(data, poison, seen);
  dir_grant(entry, core, request, state);

  switch (request_opcode) {
    case OPC_READ_SHARED:
    case OPC_READ_UNIQUE:
    case OPC_UPGRADE: {
      int want_state = request_opcode == OPC_READ_SHARED ? -1 : GNT_E;
      if (error) fail(core, addr, 0, 1, "%s granted with error", name);
      if (state != GNT_S && state != GNT_E)
        fail(core, addr, GNT_E, (uint64_t)state, "%s granted a state other than S or E", name);
      else if (want_state >= 0 && state != want_state)
        fail(core, addr, (uint64_t)want_state, (uint64_t)state, "%s granted the wrong state", name);
      if (!has_data && request_opcode != OPC_UPGRADE)
        fail(core, addr, 1, 0, "%s granted without data", name);
      if (!has_data && request_opcode == OPC_UPGRADE && entry->l1[core] != ST_S)
        fail(core, addr, ST_S, (uint64_t)entry->l1[core],
             "Upgrade granted without data to a core that no longer holds the line");
      if (has_data && request_opcode == OPC_UPGRADE && entry->l1[core] != ST_I)
        fail(core, addr, ST_I, (uint64_t)entry->l1[core],
             "Upgrade granted with data while the requester still holds the line in S");

      // one writer or only readers
      for (int other = 0; other < CORES; other++) {
        if (other == core) continue;
        if (state == GNT_E && entry->l1[other] != ST_I)
          fail(core, addr, ST_I, (uint64_t)entry->l1[other],
               "E granted while core %d still holds the line", other);
        if (state == GNT_S && entry->l1[other] >= ST_E)
          fail(core, addr, ST_S, (uint64_t)entry->l1[other],
               "S granted while core %d holds the line in E or M", other);
      }
      if (has_data) observe_coherent(entry, core, seen, name);
      if (state == GNT_S || state == GNT_E) entry->l1[core] = state == GNT_S ? ST_S : ST_E;
      break;
    }

    case OPC_EVICT_CLEAN:
    case OPC_EVICT_DIRTY:
      if (state != GNT_I || has_data || error)
        fail(core, addr, 0, (uint64_t)(state | has_data << 2 | error << 3),
             "%s grant not I without data", name);
      break;

    case OPC_READ_UNCACHED:
      if (state != GNT_I || !has_data || error)
        fail(core, addr, 4, (uint64_t)(state | has_data << 2 | error << 3),
             "ReadUncached grant not I with data");
      if (has_data) {
        int before = errors;
        observe_window(entry, core, request->issued, NULL, seen, name);
        if (errors == before)
          for (int word = 0; word < WORDS; word++)
            note_absent(entry, word, seen[word], 0xFF, request->issued);
      }
      break;

    case OPC_WRITE_UNCACHED:
      if (state != GNT_I || has_data || error)
        fail(core, addr, 0, (uint64_t)(state | has_data << 2 | error << 3),
             "WriteUncached grant not I without data");
      if (request->op >= 0) commit_op(entry, &entry->ops[request->op]);
      break;

    case OPC_ATOMIC:
      if (!amo_enabled) {
        if (state != GNT_I || has_data || !error)
          fail(core, request->addr, 8, (uint64_t)(state | has_data << 2 | error << 3),
               "Atomic without the ALU not granted I with error");
        break;
      }
      if (state != GNT_I || !has_data || error) {
        fail(core, request->addr, 4, (uint64_t)(state | has_data << 2 | error << 3),
             "Atomic grant not I with data");
        break;
      }
      {
        int before = errors;
        observe_window(entry, core, request->issued, &entry->ops[request->op], seen, name);
        if (errors == before)
          for (int word = 0; word < WORDS; word++)
            note_absent(entry, word, seen[word], 0xFF, request->issued);
      }
      commit_atomic(entry, core, &entry->ops[request->op], seen);
      break;
  }

  if (request->op >= 0) entry->ops[request->op].used = 0;
  request->used = 0;
}

void yl2_ref_snoop(int core, long long line, int opcode, int state_after, int has_data) {
  line_t *entry = find_line((uint64_t)line, 1);
  (void)has_data;
  dir_snoop(entry, core, opcode, state_after);
  entry->l1[core] = state_after ? ST_S : ST_I;
  trace_words((uint64_t)line, core, state_after ? "snoop, keeps S" : "snoop, to I", NULL);
}

void yl2_ref_owner_line(int core, long long line, const svBitVecVal *data, int poison) {
  line_t *entry = find_line((uint64_t)line, 1);
  word_t seen[WORDS];
  if (entry->l1[core] != ST_E && entry->l1[core] != ST_M) {
    fail(core, (uint64_t)line << 6, ST_E, (uint64_t)entry->l1[core],
         "store by a core that does not own the line");
    return;
  }
  entry->l1[core] = ST_M;
  entry->changed_at = now;
  trace_words((uint64_t)line, core, "store", data);
  words_of(data, poison, seen);
  for (int word = 0; word < WORDS; word++) {
    word_t current[HISTORY];
    int count = current_values(&entry->words[word], current);
    int same = 0;
    if ((entry->undefined >> word) & 1) {
      define_word(entry, word, seen[word]);
      continue;
    }
    for (int i = 0; i < count; i++) same |= word_equal(current[i], seen[word]);
    if (!same) note_overwrite(&entry->words[word], 0xFF);
    group_clear(&entry->words[word]);
    set_current(&entry->words[word], &seen[word], 1);
  }
}

void yl2_ref_load(int core, long long addr_in, long long value, int poison) {
  uint64_t addr = (uint64_t)addr_in;
  line_t *entry = find_line(addr >> 6, 1);
  int word = (int)((addr >> 3) & 7);
  word_state_t *state = &entry->words[word];
  word_t bases[HISTORY];
  op_t *ops[OPS];
  unsigned found;
  word_t seen = {(uint64_t)value, poison};
  int base_count = current_values(state, bases);
  int count = pending_ops(entry, word, NULL, ops);

  if (entry->l1[core] == ST_I) {
    fail(core, addr, 1, 0, "load hit on a line the core does not hold");
    return;
  }
  if (unchecked(entry, word, now)) return;
  if (!reachable(bases, base_count, word, ops, count, seen, &found))
    fail(core, addr, bases[0].value, seen.value, "load hit returns a stale value");
}

// an upset outside the block's ports (memory read error, array double error) poisons whole beats
void yl2_ref_poison_beats(long long line, int beats) {
  line_t *entry = find_line((uint64_t)line, 1);
  word_t poisoned = {0, 1};
  entry->changed_at = now;
  for (int word = 0; word < WORDS; word++) {
    if (!((beats >> (word / 4)) & 1)) continue;
    note_overwrite(&entry->words[word], 0xFF);
    group_clear(&entry->words[word]);
    set_current(&entry->words[word], &poisoned, 1);
  }
}

// check_poison 0 compares values only, 1 values and poison, and 2 is for the memory copy of a
// line clean in the L2: there a poisoned word may hold anything, because a fill or array error
// poisons the L2 copy alone and a clean line is never written back
void yl2_ref_final(long long line, const svBitVecVal *data, int poison, int check_poison,
                   const char *where) {
  line_t *entry = find_line((uint64_t)line, 0);
  word_t seen[WORDS];
  if (!entry) return;
  words_of(data, poison, seen);
  for (int word = 0; word < WORDS; word++) {
    word_t bases[HISTORY];
    int count = current_values(&entry->words[word], bases);
    int match = 0;
    if (unchecked(entry, word, now)) continue;
    for (int i = 0; i < count; i++) {
      if (check_poison == 2 ? bases[i].poison || word_equal(bases[i], seen[word])
          : check_poison    ? word_equal(bases[i], seen[word])
                            : (bases[i].poison || bases[i].value == seen[word].value))
        match = 1;
    }
    if (!match)
      fail(-1, word_addr(entry->line, word), bases[0].value, seen[word].value,
           "final contents wrong in %s", where);
  }
}

// a maintenance operation dropped the line, so memory's value is the latest
void yl2_ref_set_line(long long line, const svBitVecVal *data, int poison) {
  line_t *entry = find_line((uint64_t)line, 1);
  word_t seen[WORDS];
  entry->changed_at = now;
  words_of(data, poison, seen);
  for (int word = 0; word < WORDS; word++) {
    if ((entry->undefined >> word) & 1) {
      define_word(entry, word, seen[word]);
      continue;
    }
    note_overwrite(&entry->words[word], 0xFF);
    group_clear(&entry->words[word]);
    set_current(&entry->words[word], &seen[word], 1);
  }
}

// A writeback answered with an error leaves the line's memory value undefined, and the L2 may
// read it back from there, so the line is not checked until it is written again.
void yl2_ref_line_undefined(long long line) {
  line_t *entry = find_line((uint64_t)line, 1);
  entry->undefined = (1u << WORDS) - 1;
  entry->changed_at = now;
  trace_words(entry->line, -1, "write error, memory value undefined", NULL);
}

// an uncorrectable directory state word sends SnoopInvalidate to every core
void yl2_ref_state_lost(long long line) { find_line((uint64_t)line, 1)->state_lost = 1; }

// Memory holds the line as one lookup at or after cycle from found it (a flush walk, or the
// eviction of a line allocated again after the walk). A word the history does not explain needs
// the whole line from one point of that window, with some of the writes in flight there applied
// in some order, because the history misses the values a write performed ahead of earlier grants
// passed through.
void yl2_ref_window_final(long long line, const svBitVecVal *data, int poison, long long from,
                          const char *where) {
  line_t *entry = find_line((uint64_t)line, 0);
  word_t seen[WORDS];
  unsigned words = 0;
  unsigned missing = 0;
  unsigned alone = 0;
  int undecided = 0;
  uint64_t start = (uint64_t)from > WINDOW_SLACK ? (uint64_t)from - WINDOW_SLACK : 0;
  if (!entry) return;
  words_of(data, poison, seen);
  for (int word = 0; word < WORDS; word++) {
    word_t bases[HISTORY];
    int count = window_values(&entry->words[word], (uint64_t)from, bases);
    int match = 0;
    if (unchecked(entry, word, (uint64_t)from)) continue;
    if (history_lost(&entry->words[word], (uint64_t)from)) {
      fail(-1, word_addr(entry->line, word), (uint64_t)from, entry->words[word].dropped_until,
           "%s: reference model dropped values newer than cycle %lld", where, from);
      continue;
    }
    words |= 1u << word;
    for (int i = 0; i < count; i++)
      if (word_equal(bases[i], seen[word])) match = 1;
    if (!match) missing |= 1u << word;
  }
  if (!missing || window_matches(entry, start, NULL, seen, words, 1, &undecided)) return;

  if (undecided)
    fail(-1, entry->line << 6, (uint64_t)from, 0,
         "%s: reference model dropped the grants or cannot order the writes after a point of the "
         "window", where);
  for (int word = 0; word < WORDS; word++) {
    word_t bases[HISTORY];
    int count;
    if (!((missing >> word) & 1)) continue;
    if (window_matches(entry, start, NULL, seen, 1u << word, 1, NULL)) {
      alone |= 1u << word;
      continue;
    }
    count = window_values(&entry->words[word], (uint64_t)from, bases);
    if (window_matches(entry, start, NULL, seen, 1u << word, 0, NULL))
      fail(-1, word_addr(entry->line, word), count ? bases[0].value : 0, seen[word].value,
           "%s holds a value that the next grant of the line rules out", where);
    else
      fail(-1, word_addr(entry->line, word), count ? bases[0].value : 0, seen[word].value,
           "%s holds a value older than cycle %lld", where, from);
    show_word(entry, word);
  }
  if (alone == missing) {
    fail(-1, entry->line << 6, 0, 0, "%s holds words from different points of the line's order",
         where);
    for (int word = 0; word < WORDS && errors <= MAX_MESSAGES; word++) {
      printf("  word %d seen %016" PRIx64 " poison %d\n", word, seen[word].value, seen[word].poison);
      show_word(entry, word);
    }
  }
}

#ifdef __cplusplus
}
#endif

#include "yl2_ref_io.c"
