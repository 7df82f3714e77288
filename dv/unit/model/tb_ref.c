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

enum { READ_SHARED, READ_UNIQUE, UPGRADE, EVICT_CLEAN, EVICT_DIRTY, READ_UNCACHED, WRITE_UNCACHED,
       ATOMIC };
enum { GNT_I, GNT_S, GNT_E };
enum { AMO_SWAP, AMO_ADD };

#define WORDS 8
#define LINE 0x1fc1adull
#define IO_LINE 0x20001d0ull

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

  return failures != 0;
}
