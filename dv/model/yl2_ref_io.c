// I/O port requests, source 8. Built as part of yl2_ref.c, whose line table,
// word histories and write search it uses.

#define IO_ORDER_OPS 9
#define IO_ORDER_EXTRA 4

static int io_match(word_t value, word_t target, uint8_t bytes) {
  uint64_t lanes = 0;
  if (value.poison != target.poison) return 0;
  if (value.poison) return 1;
  for (int byte = 0; byte < 8; byte++)
    if ((bytes >> byte) & 1) lanes |= 0xFFull << (8 * byte);
  return ((value.value ^ target.value) & lanes) == 0;
}

// pending writes applied in any order, to a depth, compared on some bytes
static int io_search(word_t value, int word, op_t **ops, int count, unsigned used, int depth,
                     word_t target, uint8_t bytes) {
  if (io_match(value, target, bytes)) return 1;
  if (depth == 0) return 0;
  for (int i = 0; i < count; i++) {
    if ((used >> i) & 1) continue;
    if (io_search(op_apply(ops[i], word, value), word, ops, count, used | (1u << i), depth - 1,
                  target, bytes))
      return 1;
  }
  return 0;
}

// every write of an open group applied, with pending writes placed among them. A
// pending write issued before a group write was granted may come ahead of it.
static int order_search(word_t value, int word, op_t **ops, const uint64_t *entered, int count,
                        unsigned used, unsigned need, int depth, word_t target, uint8_t bytes,
                        unsigned *found) {
  if ((used & need) == need && io_match(value, target, bytes)) {
    *found = used;
    return 1;
  }
  if (depth == 0) return 0;
  for (int i = 0; i < count; i++) {
    int allowed = 1;
    if ((used >> i) & 1) continue;
    for (int j = 0; j < count; j++)
      if (j != i && !((used >> j) & 1) && entered[j] < ops[i]->issued) allowed = 0;
    if (!allowed) continue;
    if (order_search(op_apply(ops[i], word, value), word, ops, entered, count, used | (1u << i),
                     need, depth - 1, target, bytes, found))
      return 1;
  }
  return 0;
}

// a write granted long after it was performed (an I/O write answers at the end of
// its burst) may sit under L2 writes that were committed before it
static int reorder_reachable(line_t *entry, int word, const op_t *self, word_t target,
                             uint8_t bytes, unsigned *found, op_t **ops, int *group_count) {
  word_state_t *state = &entry->words[word];
  uint64_t entered[IO_ORDER_OPS];
  int count = 0;
  unsigned need;
  unsigned local_found = 0;
  op_t *local_ops[IO_ORDER_OPS];
  op_t *pending[OPS];
  int pending_count;

  if (!ops) ops = local_ops;
  if (!found) found = &local_found;
  if (state->group_count == 0 || state->base_count == 0) return 0;
  for (int i = 0; i < state->group_count && count < IO_ORDER_OPS; i++) {
    ops[count] = &state->group[i];
    entered[count++] = state->group[i].entered;
  }
  need = (1u << count) - 1;
  if (group_count) *group_count = count;
  pending_count = pending_ops(entry, word, self, pending);
  for (int i = 0; i < pending_count && count < IO_ORDER_OPS; i++) {
    ops[count] = pending[i];
    entered[count++] = NEVER;
  }
  // fewest pending writes first, so an observation places no write it does not need
  for (int extra = 0; extra <= IO_ORDER_EXTRA; extra++)
    for (int b = 0; b < state->base_count; b++)
      if (order_search(state->group_base[b], word, ops, entered, count, 0, need,
                       state->group_count + extra, target, bytes, found))
        return 1;
  return 0;
}

// a grant of S or E that only such an order explains: the pending writes it shows are
// absorbed and the word collapses to what was seen
static int reorder_observed(line_t *entry, int word, word_t seen) {
  op_t *ops[IO_ORDER_OPS];
  unsigned found = 0;
  int group_count = 0;
  word_state_t *state = &entry->words[word];
  if (!reorder_reachable(entry, word, NULL, seen, 0xFF, &found, ops, &group_count)) return 0;
  for (int i = group_count; i < IO_ORDER_OPS; i++)
    if ((found >> i) & 1) place_op(ops[i], word);
  group_clear(state);
  state->base_count = 0;
  set_current(state, &seen, 1);
  return 1;
}

// An I/O write is performed at some point between its address handshake and its write response.
// Bytes that later writes of the line overwrote keep no trace of it, so for every point the
// candidates are the current values with the write applied to the bytes not overwritten since.
static int io_hidden_values(line_t *entry, int word, const op_t *op, word_t *out) {
  word_state_t *state = &entry->words[word];
  word_t current[HISTORY];
  int current_count = current_values(state, current);
  uint8_t hidden = 0;
  uint8_t last_keep = op->mask[word];
  int count = 0;

  // newest first, so each step hides the bytes of one more write
  for (int k = 0; k < state->overwrite_count; k++) {
    int index = (state->overwrite_next + OVERWRITES - 1 - k) % OVERWRITES;
    op_t partial = *op;
    uint8_t keep;
    if (state->overwrites[index].time <= op->issued ||
        state->overwrites[index].time <= op->not_before[word])
      break;
    hidden |= state->overwrites[index].mask;
    keep = op->mask[word] & (uint8_t)~hidden;
    if (keep == last_keep) continue;
    last_keep = keep;
    partial.mask[word] = keep;
    for (int i = 0; i < current_count && count < CANDIDATES; i++) {
      word_t value = op_apply(&partial, word, current[i]);
      int present = 0;
      for (int j = 0; j < count; j++) present |= word_equal(out[j], value);
      if (!present) out[count++] = value;
    }
  }
  return count;
}

// An open I/O write seen before its response with only some of its bytes, because writes after
// it covered the others. An observation that makes the requester a sharer absorbs it.
static int hidden_reachable(line_t *entry, int word, const word_t *bases, int base_count,
                            word_t target, uint8_t bytes, int absorb) {
  for (int slot = 0; slot < OPS; slot++) {
    op_t *op = &entry->ops[slot];
    word_state_t *state = &entry->words[word];
    uint8_t hidden = 0;
    if (!op->used || op->core != IO_SOURCE || op->late || !op_touches(op, word)) continue;
    if ((op->absorbed >> word) & 1) continue;
    for (int k = 0; k < state->overwrite_count; k++) {
      int index = (state->overwrite_next + OVERWRITES - 1 - k) % OVERWRITES;
      op_t partial = *op;
      if (state->overwrites[index].time <= op->issued ||
          state->overwrites[index].time <= op->not_before[word])
        break;
      hidden |= state->overwrites[index].mask;
      partial.mask[word] = op->mask[word] & (uint8_t)~hidden;
      for (int b = 0; b < base_count; b++)
        if (io_match(op_apply(&partial, word, bases[b]), target, bytes)) {
          if (absorb) {
            place_op(op, word);
            note_overwrite(state, partial.mask[word]);
          }
          return 1;
        }
    }
  }
  return 0;
}

// The line request of an I/O read is looked up at one point of the read's window, as a
// ReadUncached is. Writes granted after that point may still be performed before it, each on
// its own, so a read can lie between two writes that a later observation shows together.
static int io_window_reachable(line_t *entry, int word, uint64_t from, word_t target,
                               uint8_t bytes) {
  const word_state_t *state = &entry->words[word];
  flight_t all[OPS + RECENT];
  int all_count = window_flights(entry, from, NULL, all);
  uint64_t points[2 * (HISTORY + OPS + RECENT) + 1];
  int point_count = 0;

  points[point_count++] = from;
  for (int i = 0; i < state->count; i++) {
    const version_t *version = &state->history[i];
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
    op_t *ops[OPS + RECENT];
    word_t values[CANDIDATES];
    int count = 0;
    int value_count;
    int repeated = 0;
    int depth;

    for (int q = 0; q < p; q++) repeated |= points[q] == t;
    if (repeated) continue;
    for (int f = 0; f < all_count; f++) {
      all[f].point = t;
      if (all[f].issued <= t && (all[f].granted == NEVER || all[f].granted > t) &&
          flight_touches(&all[f], word))
        ops[count++] = (op_t *)all[f].op;
    }
    value_count = values_at(state, t, values);
    depth = count < SEARCH_DEPTH ? count : SEARCH_DEPTH;
    for (int v = 0; v < value_count; v++)
      if (io_search(values[v], word, ops, count, 0, depth, target, bytes)) return 1;
  }
  return 0;
}

#ifdef __cplusplus
extern "C" {
#endif

// a line write of an I/O burst, open from the address handshake
int yl2_io_write_open(long long line_in, const svBitVecVal *data, const svBitVecVal *mask) {
  uint64_t line = (uint64_t)line_in;
  line_t *entry = find_line(line, 1);
  for (int slot = 0; slot < OPS; slot++) {
    op_t *op = &entry->ops[slot];
    if (op->used) continue;
    memset(op, 0, sizeof *op);
    op->used = 1;
    op->core = IO_SOURCE;
    op->opcode = OPC_WRITE_UNCACHED;
    op->issued = now;
    for (int word = 0; word < WORDS; word++) {
      op->data[word] = ((uint64_t)data[2 * word + 1] << 32) | data[2 * word];
      op->mask[word] = (uint8_t)((mask[word / 4] >> (8 * (word % 4))) & 0xFF);
    }
    if (line == trace_line) {
      char event[64];
      snprintf(event, sizeof event, "I/O write address, slot %d, mask %08x%08x", slot, mask[1],
               mask[0]);
      trace_words(line, IO_SOURCE, event, data);
    }
    return slot;
  }
  fail(IO_SOURCE, line << 6, 0, 0, "reference model op table full");
  return -1;
}

// the write response: the line write is visible to every agent from now on
void yl2_io_write_commit(long long line_in, int slot) {
  line_t *entry = find_line((uint64_t)line_in, 0);
  op_t *op;
  word_t hidden[WORDS][CANDIDATES];
  int hidden_count[WORDS];
  if (!entry || slot < 0 || slot >= OPS || !entry->ops[slot].used) return;
  op = &entry->ops[slot];
  if (entry->line == trace_line) {
    char event[64];
    snprintf(event, sizeof event, "I/O write response, slot %d issued %" PRIu64, slot, op->issued);
    trace_words(entry->line, IO_SOURCE, event, NULL);
  }

  dir_io_write(entry, op);
  for (int word = 0; word < WORDS; word++) {
    hidden_count[word] = 0;
    if (!op_touches(op, word) || ((op->absorbed >> word) & 1)) continue;
    if ((entry->undefined >> word) & 1) continue;
    hidden_count[word] = io_hidden_values(entry, word, op, hidden[word]);
  }
  commit_op(entry, op);
  for (int word = 0; word < WORDS; word++) {
    word_t values[HISTORY + CANDIDATES];
    int count;
    if (!hidden_count[word]) continue;
    count = current_values(&entry->words[word], values);
    for (int i = 0; i < hidden_count[word] && count < CANDIDATES; i++) values[count++] = hidden[word][i];
    set_current(&entry->words[word], values, count);
  }
  op->used = 0;
}

// one read beat: the enabled lanes hold values of their words seen since the address
// handshake, or reachable through writes in flight. SLVERR stands for a poisoned beat.
void yl2_io_read_check(long long addr_in, const svBitVecVal *data, int lanes, int slverr,
                       long long from) {
  uint64_t addr = (uint64_t)addr_in & 0xFFFFFFFFFFE0ull;
  line_t *entry = find_line(addr >> 6, 1);
  int half = (int)((addr >> 5) & 1);

  if (entry->line == trace_line)
    printf("TRACE cycle %" PRIu64 " core %d I/O read beat %d, lanes %08x, accepted %lld%s, data"
           " %08x%08x %08x%08x %08x%08x %08x%08x\n",
           now, IO_SOURCE, half, (unsigned)lanes, from, slverr ? ", SLVERR" : "", data[1], data[0],
           data[3], data[2], data[5], data[4], data[7], data[6]);

  if (lanes) dir_io_read(entry, (uint64_t)from);
  for (int index = 0; index < 4; index++) {
    int word = 4 * half + index;
    uint8_t bytes = (uint8_t)(((unsigned)lanes >> (8 * index)) & 0xFF);
    word_state_t *state = &entry->words[word];
    word_t target;
    word_t bases[HISTORY];
    op_t *ops[OPS];
    int base_count;
    int count;
    int depth;
    int matched = 0;

    if (!bytes || unchecked(entry, word, (uint64_t)from)) continue;
    if (history_lost(state, (uint64_t)from)) {
      fail(IO_SOURCE, word_addr(entry->line, word), (uint64_t)from, state->dropped_until,
           "reference model dropped values inside an I/O read's window");
      continue;
    }
    target.value = ((uint64_t)data[2 * index + 1] << 32) | data[2 * index];
    target.poison = slverr != 0;
    base_count = window_values(state, (uint64_t)from, bases);
    count = pending_ops(entry, word, NULL, ops);
    depth = count < SEARCH_DEPTH ? count : SEARCH_DEPTH;
    for (int b = 0; b < base_count && !matched; b++)
      matched = io_search(bases[b], word, ops, count, 0, depth, target, bytes);
    if (!matched) matched = reorder_reachable(entry, word, NULL, target, bytes, NULL, NULL, NULL);
    if (!matched) matched = hidden_reachable(entry, word, bases, base_count, target, bytes, 0);
    if (!matched) matched = io_window_reachable(entry, word, (uint64_t)from, target, bytes);
    if (matched) note_absent(entry, word, target, bytes, (uint64_t)from);
    if (!matched) {
      word_t expected[HISTORY];
      current_values(state, expected);
      fail(IO_SOURCE, word_addr(entry->line, word), expected[0].value, target.value,
           "I/O read %s outside its window (lanes %02x)",
           slverr ? "SLVERR on a beat that is not poisoned" : "data", bytes);
      if (!slverr && expected[0].poison)
        fail(IO_SOURCE, word_addr(entry->line, word), 1, 0, "I/O read of a poisoned word is OKAY");
      show_word(entry, word);
    }
  }
}

#ifdef __cplusplus
}
#endif
