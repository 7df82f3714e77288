#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "svdpi.h"

void yl2_ref_init(int seed_value, int amo_en);
void yl2_ref_cycle(long long cycle);
int yl2_ref_errors(void);
void yl2_ref_issue(int core, int opcode, long long addr_in, const svBitVecVal *data,
                   const svBitVecVal *mask, int amo_op, int amo_size);
void yl2_ref_grant(int core, long long line_in, int opcode, int state, int has_data, int error,
                   const svBitVecVal *data, int poison);
void yl2_ref_snoop(int core, long long line, int opcode, int state_after, int has_data);
int yl2_io_write_open(long long line_in, const svBitVecVal *data, const svBitVecVal *mask);
void yl2_io_write_commit(long long line_in, int slot);
void yl2_io_read_check(long long addr_in, const svBitVecVal *data, int lanes, int slverr,
                       long long from);
void yl2_ref_line_undefined(long long line);
void yl2_ref_state_lost(long long line);
void yl2_ref_window_final(long long line, const svBitVecVal *data, int poison, long long from,
                          const char *where);

enum { READ_SHARED, READ_UNIQUE, UPGRADE, EVICT_CLEAN, EVICT_DIRTY, READ_UNCACHED, WRITE_UNCACHED,
       ATOMIC };
enum { GNT_I, GNT_S, GNT_E };
enum { AMO_SWAP, AMO_ADD };

#define WORDS 8
#define LINE 0x1fc1adull
#define IO_LINE 0x20001d0ull
#define DIR_LINE 0x3a0044ull
#define ERROR_LINE 0x1c2e93ull
#define FLUSH_LINE 0x200008dull

typedef struct {
  uint64_t word[WORDS];
} line_value_t;

static int failures;

static void to_bits(const line_value_t *value, svBitVecVal *bits) {
  for (int word = 0; word < WORDS; word++) {
    bits[2 * word] = (svBitVecVal)value->word[word];
    bits[2 * word + 1] = (svBitVecVal)(value->word[word] >> 32);
  }
}

static line_value_t initial_line(uint64_t line) {
  line_value_t value;
  for (int word = 0; word < WORDS; word++)
    value.word[word] = (0xC0DEull << 48) | (line << 6) | ((uint64_t)word << 3);
  return value;
}

// byte mask of whole words, then a byte mask inside one word
static void word_mask(svBitVecVal *mask, unsigned words, int word, uint8_t bytes) {
  uint64_t bits = 0;
  for (int w = 0; w < WORDS; w++)
    if ((words >> w) & 1) bits |= 0xFFull << (8 * w);
  if (word >= 0) bits |= (uint64_t)bytes << (8 * word);
  mask[0] = (svBitVecVal)bits;
  mask[1] = (svBitVecVal)(bits >> 32);
}

static void at(long long cycle) { yl2_ref_cycle(cycle); }

static void issue(int core, int opcode, uint64_t addr, const line_value_t *data,
                  const svBitVecVal *mask, int amo_op, int amo_size) {
  svBitVecVal bits[16] = {0};
  svBitVecVal none[2] = {0, 0};
  if (data) to_bits(data, bits);
  yl2_ref_issue(core, opcode, (long long)addr, bits, mask ? mask : none, amo_op, amo_size);
}

static void grant(int core, uint64_t line, int opcode, int state, const line_value_t *data) {
  svBitVecVal bits[16] = {0};
  if (data) to_bits(data, bits);
  yl2_ref_grant(core, (long long)line, opcode, state, data != NULL, 0, bits, 0);
}

// 32-bit Atomic add on the low half of one word, operand in the lanes of its address
static void issue_add(int core, uint64_t line, int word, uint32_t operand) {
  line_value_t data;
  memset(&data, 0, sizeof data);
  data.word[word] = operand;
  issue(core, ATOMIC, (line << 6) | ((uint64_t)word << 3), &data, NULL, AMO_ADD, 0);
}

static void expect(const char *name, int want_error) {
  int errors = yl2_ref_errors();
  if ((errors != 0) == want_error) {
    printf("PASS %s\n", name);
  } else {
    printf("FAIL %s: %d model errors, expected %s\n", name, errors, want_error ? "some" : "none");
    failures++;
  }
}

static void apply_write(line_value_t *value, const line_value_t *data, const svBitVecVal *mask) {
  uint64_t bits = (uint64_t)mask[1] << 32 | mask[0];
  for (int word = 0; word < WORDS; word++)
    for (int byte = 0; byte < 8; byte++) {
      uint64_t lane = 0xFFull << (8 * byte);
      if ((bits >> (8 * word + byte)) & 1)
        value->word[word] = (value->word[word] & ~lane) | (data->word[word] & lane);
    }
}

// An optional first write by core 4 (granted at cycle first_grant, none when 0), the Atomic of core
// 6 issued at 694, a write by core 5 over word 5 granted at write_grant, a ReadShared of core 3
// granted at 772 that sees both writes, and the Atomic's grant at 775 with the line as it was
// after the first write alone (stale 0), after both (stale 1) or before either (stale 2).
static void atomic_behind_write(const char *name, unsigned first_bytes, long long first_grant,
                                unsigned write_bytes, long long write_grant, int stale,
                                int want_error) {
  line_value_t first_data;
  line_value_t write_data;
  line_value_t before = initial_line(LINE);
  line_value_t written;
  svBitVecVal first_mask[2];
  svBitVecVal write_mask[2];

  yl2_ref_init(1, 1);
  for (int word = 0; word < WORDS; word++) {
    first_data.word[word] = 0x4140000000000000ull | word;
    write_data.word[word] = 0x5150000000000000ull | word;
  }
  word_mask(first_mask, 0, 5, (uint8_t)first_bytes);
  word_mask(write_mask, 0, 5, (uint8_t)write_bytes);

  at(600);
  issue(5, WRITE_UNCACHED, LINE << 6, &write_data, write_mask, 0, 0);
  if (first_grant) {
    at(610);
    issue(4, WRITE_UNCACHED, LINE << 6, &first_data, first_mask, 0, 0);
  }
  if (first_grant && first_grant < 694) {
    at(first_grant);
    grant(4, LINE, WRITE_UNCACHED, GNT_I, NULL);
  }
  at(694);
  issue_add(6, LINE, 5, 7);
  if (first_grant > 694) {
    at(first_grant);
    grant(4, LINE, WRITE_UNCACHED, GNT_I, NULL);
  }
  at(write_grant);
  grant(5, LINE, WRITE_UNCACHED, GNT_I, NULL);

  if (first_grant) apply_write(&before, &first_data, first_mask);
  written = before;
  apply_write(&written, &write_data, write_mask);
  at(765);
  issue(3, READ_SHARED, LINE << 6, NULL, NULL, 0, 0);
  at(772);
  grant(3, LINE, READ_SHARED, GNT_E, &written);
  at(775);
  if (stale == 2) before = initial_line(LINE);
  grant(6, LINE, ATOMIC, GNT_I, stale == 1 ? &written : &before);
  expect(name, want_error);
}

static int io_open(const line_value_t *data, const svBitVecVal *mask) {
  svBitVecVal bits[16];
  to_bits(data, bits);
  return yl2_io_write_open(IO_LINE, bits, mask);
}

// An I/O write to words 4 to 7 or to the whole line (AW at 100), a full-line I/O write (AW at 150, B at 400) that takes
// a lower slot, and core 6's uncached write over words 4 and 5 granted at 220. A ReadShared of core
// 2 granted at 270 sees the first I/O write under core 6's (torn 0) or the full-line write in words
// 4 to 7 alone (torn 1), and one granted at 420 sees the full-line write whole (stale 0) or in words
// 0 to 3 alone (stale 1).
static void io_case(const char *name, unsigned first_words, int torn, int stale, int want_error) {
  line_value_t early;
  line_value_t first;
  line_value_t full;
  line_value_t core_data;
  line_value_t seen;
  line_value_t value = initial_line(IO_LINE);
  svBitVecVal early_mask[2];
  svBitVecVal first_mask[2];
  svBitVecVal full_mask[2];
  svBitVecVal core_mask[2];
  int early_slot;
  int first_slot;
  int full_slot;

  yl2_ref_init(1, 1);
  for (int word = 0; word < WORDS; word++) {
    early.word[word] = 0xDDDD0000DDDD0000ull | word;
    first.word[word] = 0xAAAA0000AAAA0000ull | word;
    full.word[word] = 0xBBBB0000BBBB0000ull | word;
    core_data.word[word] = 0xCCCC0000CCCC0000ull | word;
  }
  word_mask(early_mask, 0x0F, -1, 0);
  word_mask(first_mask, first_words, -1, 0);
  word_mask(full_mask, 0xFF, -1, 0);
  word_mask(core_mask, 0, 4, 0x0F);
  core_mask[1] |= 0x0F00;

  at(50);
  early_slot = io_open(&early, early_mask);
  at(100);
  first_slot = io_open(&first, first_mask);
  at(120);
  yl2_io_write_commit(IO_LINE, early_slot);
  apply_write(&value, &early, early_mask);
  at(150);
  full_slot = io_open(&full, full_mask);
  at(200);
  issue(6, WRITE_UNCACHED, IO_LINE << 6, &core_data, core_mask, 0, 0);
  at(220);
  grant(6, IO_LINE, WRITE_UNCACHED, GNT_I, NULL);

  apply_write(&value, &first, first_mask);
  apply_write(&value, &core_data, core_mask);
  seen = value;
  if (torn)
    for (int word = 4; word < WORDS; word++) seen.word[word] = full.word[word];
  at(250);
  issue(2, READ_SHARED, IO_LINE << 6, NULL, NULL, 0, 0);
  at(270);
  grant(2, IO_LINE, READ_SHARED, GNT_E, &seen);
  at(290);
  yl2_ref_snoop(2, IO_LINE, 0, 0, 0);

  at(300);
  yl2_io_write_commit(IO_LINE, first_slot);
  at(400);
  yl2_io_write_commit(IO_LINE, full_slot);
  seen = full;
  if (stale)
    for (int word = 4; word < WORDS; word++) seen.word[word] = value.word[word];
  at(410);
  issue(2, READ_SHARED, IO_LINE << 6, NULL, NULL, 0, 0);
  at(420);
  grant(2, IO_LINE, READ_SHARED, GNT_E, &seen);
  expect(name, want_error);
}

// Core 0 writes bytes 0, 2, 3, 5 and 7 of word 6 (issued at 100) and core 4 bytes 0 to 3 and 6
// (issued at 110). Core 4's grant arrives first (150), core 0's at 155. An I/O read accepted at
// `accepted` returns bytes 0, 1, 6 and 7 at 170 with core 0's write alone (order 0), core 4's
// alone (order 1) or with bytes no order gives (order 2).
static void io_read_case(const char *name, long long accepted, int order, int want_error) {
  line_value_t first;
  line_value_t second;
  line_value_t seen = initial_line(IO_LINE);
  svBitVecVal first_mask[2];
  svBitVecVal second_mask[2];
  svBitVecVal bits[16];
  svBitVecVal beat[8];

  yl2_ref_init(1, 1);
  memset(&first, 0, sizeof first);
  memset(&second, 0, sizeof second);
  first.word[6] = 0xB000000000000787ull;
  second.word[6] = 0xB400000000000987ull;
  word_mask(first_mask, 0, 6, 0xAD);
  word_mask(second_mask, 0, 6, 0x4F);

  at(100);
  issue(0, WRITE_UNCACHED, IO_LINE << 6, &first, first_mask, 0, 0);
  at(110);
  issue(4, WRITE_UNCACHED, IO_LINE << 6, &second, second_mask, 0, 0);
  at(150);
  grant(4, IO_LINE, WRITE_UNCACHED, GNT_I, NULL);
  at(155);
  grant(0, IO_LINE, WRITE_UNCACHED, GNT_I, NULL);

  if (order == 0) apply_write(&seen, &first, first_mask);
  if (order == 1) apply_write(&seen, &second, second_mask);
  if (order == 2) seen.word[6] = 0x1234000000005678ull;
  to_bits(&seen, bits);
  memcpy(beat, &bits[8], sizeof beat);
  at(170);
  yl2_io_read_check((long long)((IO_LINE << 6) | 32), beat, 0xC3 << 16, 0, accepted);
  expect(name, want_error);
}

static void snoop(int core, uint64_t line, int downgrade) {
  yl2_ref_snoop(core, (long long)line, downgrade, downgrade, 0);
}

static void held_exclusive(int core, long long cycle) {
  line_value_t value = initial_line(DIR_LINE);
  at(cycle - 5);
  issue(core, READ_SHARED, DIR_LINE << 6, NULL, NULL, 0, 0);
  at(cycle);
  grant(core, DIR_LINE, READ_SHARED, GNT_E, &value);
}

// Core 1 is granted E at 20 where the case needs it. The other requests and snoops of each case
// are listed with it.
enum {
  SHARED_WITH_HOLDER,
  SHARED_WITHOUT_SHARER,
  SHARED_BESIDE_EVICTION,
  SHARED_AFTER_EVICTION,
  SNOOP_DURING_EVICTION,
  SNOOP_AFTER_EVICTION,
  SNOOP_TO_NO_HOLDER,
  DOWNGRADE_TO_SHARER,
  WRITE_PAST_HOLDER,
  WRITE_AFTER_INVALIDATE,
  WRITE_BESIDE_LATER_READER,
  UNCACHED_PAST_OWNER,
  SNOOP_AFTER_STATE_LOST
};

static void directory_case(const char *name, int variant, int want_error) {
  line_value_t value = initial_line(DIR_LINE);
  yl2_ref_init(1, 1);

  switch (variant) {
    // a ReadShared at 30 granted S at 40
    case SHARED_WITH_HOLDER:
    case SHARED_WITHOUT_SHARER:
    case SHARED_BESIDE_EVICTION:
    case SHARED_AFTER_EVICTION:
      if (variant != SHARED_WITHOUT_SHARER) held_exclusive(1, 20);
      if (variant == SHARED_BESIDE_EVICTION || variant == SHARED_AFTER_EVICTION) {
        at(25);
        issue(1, EVICT_CLEAN, DIR_LINE << 6, NULL, NULL, 0, 0);
      }
      if (variant == SHARED_AFTER_EVICTION) {
        at(28);
        grant(1, DIR_LINE, EVICT_CLEAN, GNT_I, NULL);
      }
      at(30);
      issue(2, READ_SHARED, DIR_LINE << 6, NULL, NULL, 0, 0);
      if (variant == SHARED_WITH_HOLDER) {
        at(35);
        snoop(1, DIR_LINE, 1);
      }
      at(40);
      grant(2, DIR_LINE, READ_SHARED, GNT_S, &value);
      break;

    // core 1 evicts at 25, and its eviction is granted at 27 or 31 around a snoop at 29
    case SNOOP_DURING_EVICTION:
    case SNOOP_AFTER_EVICTION:
      held_exclusive(1, 20);
      at(25);
      issue(1, EVICT_CLEAN, DIR_LINE << 6, NULL, NULL, 0, 0);
      at(variant == SNOOP_AFTER_EVICTION ? 27 : 31);
      if (variant == SNOOP_AFTER_EVICTION) grant(1, DIR_LINE, EVICT_CLEAN, GNT_I, NULL);
      at(29);
      snoop(1, DIR_LINE, 0);
      if (variant == SNOOP_DURING_EVICTION) {
        at(31);
        grant(1, DIR_LINE, EVICT_CLEAN, GNT_I, NULL);
      }
      break;

    case SNOOP_TO_NO_HOLDER:
    case SNOOP_AFTER_STATE_LOST:
      held_exclusive(1, 20);
      if (variant == SNOOP_AFTER_STATE_LOST) yl2_ref_state_lost((long long)DIR_LINE);
      at(30);
      snoop(1, DIR_LINE, 0);
      snoop(3, DIR_LINE, 0);
      break;

    // a SnoopDowngrade to a core left in S by the one before
    case DOWNGRADE_TO_SHARER:
      held_exclusive(1, 20);
      at(25);
      snoop(1, DIR_LINE, 1);
      at(35);
      snoop(1, DIR_LINE, 1);
      break;

    // core 2 writes the line (issued at 30, granted at 40)
    case WRITE_PAST_HOLDER:
    case WRITE_AFTER_INVALIDATE:
    case WRITE_BESIDE_LATER_READER: {
      line_value_t data;
      svBitVecVal mask[2];
      memset(&data, 0, sizeof data);
      data.word[2] = 0x2222;
      word_mask(mask, 1u << 2, -1, 0);
      if (variant != WRITE_BESIDE_LATER_READER) held_exclusive(1, 20);
      at(30);
      issue(2, WRITE_UNCACHED, DIR_LINE << 6, &data, mask, 0, 0);
      if (variant == WRITE_AFTER_INVALIDATE) {
        at(35);
        snoop(1, DIR_LINE, 0);
      }
      if (variant == WRITE_BESIDE_LATER_READER) {
        apply_write(&value, &data, mask);
        held_exclusive(1, 36);
      }
      at(40);
      grant(2, DIR_LINE, WRITE_UNCACHED, GNT_I, NULL);
      break;
    }

    case UNCACHED_PAST_OWNER:
      held_exclusive(1, 20);
      at(30);
      issue(2, READ_UNCACHED, DIR_LINE << 6, NULL, NULL, 0, 0);
      at(40);
      grant(2, DIR_LINE, READ_UNCACHED, GNT_I, &value);
      break;
  }
  expect(name, want_error);
}

// A writeback of the line is answered with an error at 50. Core 3 may then write words 0 to 3
// (rewrite 1) or the whole line (rewrite 2), issued at 55 and granted at 58. Core 2 reads the
// line with ReadShared or ReadUncached, issued at 52 or at 60 (late) and granted at 70, and sees
// garbage in every word except those the write covered where it shows the write. With `other`
// the read goes to the next line, whose memory value is intact.
static void memory_case(const char *name, int rewrite, int shows_write, int uncached, int late,
                        int other, int want_error) {
  line_value_t data;
  line_value_t seen;
  svBitVecVal mask[2];
  int opcode = uncached ? READ_UNCACHED : READ_SHARED;
  uint64_t line = other ? ERROR_LINE + 1 : ERROR_LINE;

  yl2_ref_init(1, 1);
  for (int word = 0; word < WORDS; word++) {
    data.word[word] = 0x3333000000000000ull | (uint64_t)word;
    seen.word[word] = 0x6a6a6a6a00000000ull | (uint64_t)word;
  }
  word_mask(mask, rewrite == 2 ? 0xFF : 0x0F, -1, 0);
  if (rewrite && shows_write) apply_write(&seen, &data, mask);

  at(50);
  yl2_ref_line_undefined((long long)ERROR_LINE);
  at(late ? 60 : 52);
  issue(2, opcode, line << 6, NULL, NULL, 0, 0);
  if (rewrite) {
    at(55);
    issue(3, WRITE_UNCACHED, ERROR_LINE << 6, &data, mask, 0, 0);
    at(58);
    grant(3, ERROR_LINE, WRITE_UNCACHED, GNT_I, NULL);
  }
  at(70);
  grant(2, line, opcode, uncached ? GNT_I : GNT_E, &seen);
  expect(name, want_error);
}

// memory copy after flush-all, from FLUSH_CMD at 3012
enum {
  COPY_AT_WALK,
  COPY_AT_START,
  COPY_LATEST,
  COPY_IO_LAST,
  COPY_IO_TORN,
  COPY_UNCACHED_TORN,
  COPY_STALE
};

// The writes of one line in flush_io_traffic, seed 1, with their data and masks. Core 4 writes the
// whole line (granted at 1550), an I/O burst writes part of it (AW at 2966, B at 3391) and core 6
// writes part of it (issued at 3198, granted at 3224). With `observed` core 6 reads the line with
// ReadUnique (granted at 3380) and sees the I/O write under its own. The walk may copy the line
// before the I/O write, between the two writes or after both, and with the I/O write last only
// where no grant shows the order. A copy with the I/O write in some words only, with core 6's
// write in some words only, or without core 4's write is not a value of the line at any point
// from 3012 on.
static void flush_case(const char *name, int copy, int observed, int want_error) {
  static const uint64_t start_words[WORDS] = {
      0x079c4e679c66a92full, 0xa40000000000009dull, 0xa40000000000006cull, 0xa400000000000068ull,
      0xa200000000000075ull, 0xd17a00004eb68876ull, 0xb4bc00e700000077ull, 0x223a32da099d1f78ull};
  static const uint64_t io_words[WORDS] = {
      0x00aed6007d000000ull, 0x2000030004b00074ull, 0x004909000000004bull, 0x00002e188a000010ull,
      0x00470000dd00ea00ull, 0x800000000000ef00ull, 0x0042a40000bf009cull, 0x00006ec2480000eeull};
  line_value_t start;
  line_value_t io;
  line_value_t uncached;
  line_value_t walk;
  line_value_t latest;
  line_value_t memory;
  svBitVecVal full_mask[2];
  svBitVecVal io_mask[2] = {0x3961ad68, 0x3965824a};
  svBitVecVal uncached_mask[2] = {0x75430e54, 0x273664f7};
  svBitVecVal bits[16];
  int slot;

  yl2_ref_init(1, 1);
  for (int word = 0; word < WORDS; word++) {
    start.word[word] = start_words[word];
    io.word[word] = io_words[word];
    uncached.word[word] = 0xb600000000000171ull + (uint64_t)word;
  }
  word_mask(full_mask, 0xFF, -1, 0);
  walk = start;
  apply_write(&walk, &io, io_mask);
  latest = walk;
  apply_write(&latest, &uncached, uncached_mask);

  at(1538);
  issue(4, WRITE_UNCACHED, FLUSH_LINE << 6, &start, full_mask, 0, 0);
  at(1550);
  grant(4, FLUSH_LINE, WRITE_UNCACHED, GNT_I, NULL);
  at(2966);
  to_bits(&io, bits);
  slot = yl2_io_write_open((long long)FLUSH_LINE, bits, io_mask);
  at(3198);
  issue(6, WRITE_UNCACHED, FLUSH_LINE << 6, &uncached, uncached_mask, 0, 0);
  at(3224);
  grant(6, FLUSH_LINE, WRITE_UNCACHED, GNT_I, NULL);
  if (observed) {
    at(3362);
    issue(6, READ_UNIQUE, FLUSH_LINE << 6, NULL, NULL, 0, 0);
    at(3380);
    grant(6, FLUSH_LINE, READ_UNIQUE, GNT_E, &latest);
  }
  at(3391);
  yl2_io_write_commit((long long)FLUSH_LINE, slot);

  switch (copy) {
    case COPY_AT_WALK: memory = walk; break;
    case COPY_AT_START: memory = start; break;
    case COPY_LATEST: memory = latest; break;
    case COPY_IO_LAST:
      memory = start;
      apply_write(&memory, &uncached, uncached_mask);
      apply_write(&memory, &io, io_mask);
      break;
    case COPY_IO_TORN:
      memory = walk;
      for (int word = 4; word < WORDS; word++) memory.word[word] = start.word[word];
      break;
    case COPY_UNCACHED_TORN:
      memory = latest;
      for (int word = 4; word < WORDS; word++) memory.word[word] = walk.word[word];
      break;
    default: memory = initial_line(FLUSH_LINE); break;
  }
  to_bits(&memory, bits);
  at(5973);
  yl2_ref_window_final((long long)FLUSH_LINE, bits, 0, 3012, name);
  expect(name, want_error);
}

int main(void) {
  // allowed: the Atomic is looked up ahead of a write that covers what it changed
  atomic_behind_write("atomic_before_covering_write", 0, 0, 0xFF, 758, 0, 0);
  atomic_behind_write("atomic_before_covering_half", 0, 0, 0x0F, 758, 0, 0);
  atomic_behind_write("atomic_after_write", 0, 0, 0xFF, 758, 1, 0);
  atomic_behind_write("atomic_between_writes", 0xF0, 690, 0xFF, 758, 0, 0);

  // forbidden: the Atomic returns the word without a write it must follow, or its result is lost
  atomic_behind_write("atomic_misses_write_before_issue", 0, 0, 0xFF, 690, 0, 1);
  atomic_behind_write("atomic_result_lost_under_half", 0, 0, 0xF0, 758, 0, 1);
  atomic_behind_write("atomic_misses_first_write", 0xF0, 690, 0xFF, 758, 2, 1);

  // allowed: a full-line I/O write performed after a read that saw the line without it
  io_case("io_write_after_read", 0xF0, 0, 0, 0);
  io_case("io_write_after_read_full", 0xFF, 0, 0, 0);

  // forbidden: one line write seen in some words and not others, or lost in some words
  io_case("io_write_torn_at_read", 0xF0, 1, 0, 1);
  io_case("io_write_lost_in_half", 0xF0, 0, 1, 1);
  io_case("io_write_lost_in_half_full", 0xFF, 0, 1, 1);

  // allowed: an I/O read looked up between two writes whose grants arrive in the other order
  io_read_case("io_read_between_writes", 90, 0, 0);
  io_read_case("io_read_after_one_write", 90, 1, 0);

  // forbidden: the same read accepted after both grants, or bytes no order gives
  io_read_case("io_read_between_writes_late", 160, 0, 1);
  io_read_case("io_read_no_order", 90, 2, 1);

  // allowed: the sharer states and snoops of the grant table
  directory_case("shared_with_holder", SHARED_WITH_HOLDER, 0);
  directory_case("shared_beside_eviction", SHARED_BESIDE_EVICTION, 0);
  directory_case("snoop_during_eviction", SNOOP_DURING_EVICTION, 0);
  directory_case("write_after_invalidate", WRITE_AFTER_INVALIDATE, 0);
  directory_case("write_beside_later_reader", WRITE_BESIDE_LATER_READER, 0);
  directory_case("snoop_after_state_lost", SNOOP_AFTER_STATE_LOST, 0);

  // forbidden: S without another sharer, snoops to cores that hold nothing, holders not snooped
  directory_case("shared_without_sharer", SHARED_WITHOUT_SHARER, 1);
  directory_case("shared_after_eviction", SHARED_AFTER_EVICTION, 1);
  directory_case("snoop_after_eviction", SNOOP_AFTER_EVICTION, 1);
  directory_case("snoop_to_no_holder", SNOOP_TO_NO_HOLDER, 1);
  directory_case("downgrade_to_sharer", DOWNGRADE_TO_SHARER, 1);
  directory_case("write_past_holder", WRITE_PAST_HOLDER, 1);
  directory_case("uncached_past_owner", UNCACHED_PAST_OWNER, 1);

  // allowed: garbage after a write error, where no later write defined the word
  memory_case("read_after_write_error", 0, 0, 0, 1, 0, 0);
  memory_case("read_after_partial_rewrite", 1, 1, 0, 1, 0, 0);
  memory_case("read_after_rewrite", 2, 1, 0, 1, 0, 0);
  memory_case("uncached_read_across_rewrite", 2, 0, 1, 0, 0, 0);

  // forbidden: garbage in words that a full write defined before the read's lookup, or in
  // another line
  memory_case("read_misses_rewrite", 2, 0, 0, 1, 0, 1);
  memory_case("shared_read_misses_rewrite", 2, 0, 0, 0, 0, 1);
  memory_case("other_line_still_checked", 0, 0, 0, 1, 1, 1);

  // allowed: the walk copies the line before, between or after two writes in flight at its lookup
  flush_case("flush_copy_between_writes", COPY_AT_WALK, 1, 0);
  flush_case("flush_copy_between_writes_unseen", COPY_AT_WALK, 0, 0);
  flush_case("flush_copy_at_start", COPY_AT_START, 1, 0);
  flush_case("flush_copy_latest", COPY_LATEST, 1, 0);
  flush_case("flush_copy_io_last_unseen", COPY_IO_LAST, 0, 0);

  // forbidden: a copy in the order that core 6's ReadUnique rules out, with one write in some
  // words only, or without a write granted before the flush started
  flush_case("flush_copy_io_last", COPY_IO_LAST, 1, 1);
  flush_case("flush_copy_io_torn", COPY_IO_TORN, 1, 1);
  flush_case("flush_copy_uncached_torn", COPY_UNCACHED_TORN, 1, 1);
  flush_case("flush_copy_uncached_torn_unseen", COPY_UNCACHED_TORN, 0, 1);
  flush_case("flush_copy_stale", COPY_STALE, 1, 1);
  flush_case("flush_copy_stale_unseen", COPY_STALE, 0, 1);

  return failures != 0;
}
