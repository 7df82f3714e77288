#include <stdint.h>
#include <stdio.h>
#include <string.h>

#if defined(__has_include)
#if __has_include("../../sw/yl2_regs.h")
#include "../../sw/yl2_regs.h"
#define CSR_HEADER 1
#endif
#endif

#ifndef CSR_HEADER
#define CSR_HEADER 0
#endif

// access kinds
enum { ACC_RO, ACC_RW, ACC_WO, ACC_W1C, ACC_LOG };

typedef struct {
  const char *name;
  int offset;
  int access;
  uint32_t reset;
  uint32_t writable;
} reg_t;

// register map of the interface specification, section Registers
static const reg_t spec_regs[] = {
    {"IDENT", 0x000, ACC_RO, 0x594C3201u, 0},
    {"BUILD", 0x004, ACC_RO, 0, 0},
    {"STATUS", 0x008, ACC_RO, 0x1, 0},
    {"CLASS_MAP", 0x010, ACC_RW, 0, 0x0003FFFFu},
    {"WAY_MASK0", 0x014, ACC_RW, 0, 0xFFFFu},
    {"WAY_MASK1", 0x018, ACC_RW, 0, 0xFFFFu},
    {"WAY_MASK2", 0x01C, ACC_RW, 0, 0xFFFFu},
    {"WAY_MASK3", 0x020, ACC_RW, 0, 0xFFFFu},
    {"PREF_CTRL", 0x030, ACC_RW, 0x1821u, 0x3FF1u},
    {"SCRUB_CTRL", 0x040, ACC_RW, 0, 0x1u},
    {"SCRUB_INTERVAL", 0x044, ACC_RW, 0x10000u, 0xFFFFFFu},
    {"MNT_ADDR_LO", 0x050, ACC_RW, 0, 0xFFFFFFC0u},
    {"MNT_ADDR_HI", 0x054, ACC_RW, 0, 0xFFFFu},
    {"MNT_SETWAY", 0x058, ACC_RW, 0, 0x000F1FF3u},
    {"MNT_CMD", 0x05C, ACC_WO, 0, 0},
    {"FLUSH_CMD", 0x070, ACC_WO, 0, 0},
    {"IRQ_STATUS", 0x080, ACC_W1C, 0, 0x7Fu},
    {"IRQ_ENABLE", 0x084, ACC_RW, 0, 0x7Fu},
    {"COUNTER_CLEAR", 0x090, ACC_WO, 0, 0},
    {"ERR_LOG", 0x100, ACC_LOG, 0, 0},
    {"ERR_ADDR_LO", 0x104, ACC_RO, 0, 0},
    {"ERR_ADDR_HI", 0x108, ACC_RO, 0, 0},
    {"ERR_SET", 0x10C, ACC_RO, 0, 0},
    {"ERR_LOST_LO", 0x110, ACC_RO, 0, 0},
    {"ERR_LOST_HI", 0x114, ACC_RO, 0, 0},
};

#define SPEC_REGS ((int)(sizeof spec_regs / sizeof spec_regs[0]))
#define COUNTER_BASE 0x200
#define COUNTER_BANK_STRIDE 0x80
#define COUNTER_STRIDE 8
#define COUNTERS 15
#define BANKS 4

typedef struct {
  const char *name;
  long value;
  int present;
} header_value_t;

#define HV(spec_name, macro) {spec_name, (long)(macro), 1}
#define HV_MISSING(spec_name) {spec_name, 0, 0}

// offsets and fields as the register header gives them
static const header_value_t header_values[] = {
#if CSR_HEADER
#ifdef YL2_IDENT
    HV("IDENT", YL2_IDENT),
#else
    HV_MISSING("IDENT"),
#endif
#ifdef YL2_BUILD
    HV("BUILD", YL2_BUILD),
#else
    HV_MISSING("BUILD"),
#endif
#ifdef YL2_STATUS
    HV("STATUS", YL2_STATUS),
#else
    HV_MISSING("STATUS"),
#endif
#ifdef YL2_CLASS_MAP
    HV("CLASS_MAP", YL2_CLASS_MAP),
#else
    HV_MISSING("CLASS_MAP"),
#endif
#ifdef YL2_WAY_MASK
    HV("WAY_MASK0", YL2_WAY_MASK(0)),
#else
    HV_MISSING("WAY_MASK0"),
#endif
#ifdef YL2_WAY_MASK
    HV("WAY_MASK1", YL2_WAY_MASK(1)),
#else
    HV_MISSING("WAY_MASK1"),
#endif
#ifdef YL2_WAY_MASK
    HV("WAY_MASK2", YL2_WAY_MASK(2)),
#else
    HV_MISSING("WAY_MASK2"),
#endif
#ifdef YL2_WAY_MASK
    HV("WAY_MASK3", YL2_WAY_MASK(3)),
#else
    HV_MISSING("WAY_MASK3"),
#endif
#ifdef YL2_PREF_CTRL
    HV("PREF_CTRL", YL2_PREF_CTRL),
#else
    HV_MISSING("PREF_CTRL"),
#endif
#ifdef YL2_SCRUB_CTRL
    HV("SCRUB_CTRL", YL2_SCRUB_CTRL),
#else
    HV_MISSING("SCRUB_CTRL"),
#endif
#ifdef YL2_SCRUB_INTERVAL
    HV("SCRUB_INTERVAL", YL2_SCRUB_INTERVAL),
#else
    HV_MISSING("SCRUB_INTERVAL"),
#endif
#ifdef YL2_MNT_ADDR_LO
    HV("MNT_ADDR_LO", YL2_MNT_ADDR_LO),
#else
    HV_MISSING("MNT_ADDR_LO"),
#endif
#ifdef YL2_MNT_ADDR_HI
    HV("MNT_ADDR_HI", YL2_MNT_ADDR_HI),
#else
    HV_MISSING("MNT_ADDR_HI"),
#endif
#ifdef YL2_MNT_SETWAY
    HV("MNT_SETWAY", YL2_MNT_SETWAY),
#else
    HV_MISSING("MNT_SETWAY"),
#endif
#ifdef YL2_MNT_CMD
    HV("MNT_CMD", YL2_MNT_CMD),
#else
    HV_MISSING("MNT_CMD"),
#endif
#ifdef YL2_FLUSH_CMD
    HV("FLUSH_CMD", YL2_FLUSH_CMD),
#else
    HV_MISSING("FLUSH_CMD"),
#endif
#ifdef YL2_IRQ_STATUS
    HV("IRQ_STATUS", YL2_IRQ_STATUS),
#else
    HV_MISSING("IRQ_STATUS"),
#endif
#ifdef YL2_IRQ_ENABLE
    HV("IRQ_ENABLE", YL2_IRQ_ENABLE),
#else
    HV_MISSING("IRQ_ENABLE"),
#endif
#ifdef YL2_COUNTER_CLEAR
    HV("COUNTER_CLEAR", YL2_COUNTER_CLEAR),
#else
    HV_MISSING("COUNTER_CLEAR"),
#endif
#ifdef YL2_ERR_LOG
    HV("ERR_LOG", YL2_ERR_LOG),
#else
    HV_MISSING("ERR_LOG"),
#endif
#ifdef YL2_ERR_ADDR_LO
    HV("ERR_ADDR_LO", YL2_ERR_ADDR_LO),
#else
    HV_MISSING("ERR_ADDR_LO"),
#endif
#ifdef YL2_ERR_ADDR_HI
    HV("ERR_ADDR_HI", YL2_ERR_ADDR_HI),
#else
    HV_MISSING("ERR_ADDR_HI"),
#endif
#ifdef YL2_ERR_SET
    HV("ERR_SET", YL2_ERR_SET),
#else
    HV_MISSING("ERR_SET"),
#endif
#ifdef YL2_ERR_LOST_LO
    HV("ERR_LOST_LO", YL2_ERR_LOST_LO),
#else
    HV_MISSING("ERR_LOST_LO"),
#endif
#ifdef YL2_ERR_LOST_HI
    HV("ERR_LOST_HI", YL2_ERR_LOST_HI),
#else
    HV_MISSING("ERR_LOST_HI"),
#endif
#ifdef YL2_CNT_BASE
    HV("YL2_CNT_BASE", YL2_CNT_BASE),
#else
    HV_MISSING("YL2_CNT_BASE"),
#endif
#ifdef YL2_CNT_BANK_STRIDE
    HV("YL2_CNT_BANK_STRIDE", YL2_CNT_BANK_STRIDE),
#else
    HV_MISSING("YL2_CNT_BANK_STRIDE"),
#endif
#ifdef YL2_CNT_STRIDE
    HV("YL2_CNT_STRIDE", YL2_CNT_STRIDE),
#else
    HV_MISSING("YL2_CNT_STRIDE"),
#endif
#ifdef YL2_CNT_LO
    HV("YL2_CNT_LO(3, 14)", YL2_CNT_LO(3, 14)),
#else
    HV_MISSING("YL2_CNT_LO(3, 14)"),
#endif
#ifdef YL2_CNT_HI
    HV("YL2_CNT_HI(1, 2)", YL2_CNT_HI(1, 2)),
#else
    HV_MISSING("YL2_CNT_HI(1, 2)"),
#endif
#ifdef YL2_IDENT_VALUE
    HV("YL2_IDENT_VALUE", YL2_IDENT_VALUE),
#else
    HV_MISSING("YL2_IDENT_VALUE"),
#endif
#ifdef YL2_PREF_CTRL_RESET
    HV("YL2_PREF_CTRL_RESET", YL2_PREF_CTRL_RESET),
#else
    HV_MISSING("YL2_PREF_CTRL_RESET"),
#endif
#ifdef YL2_SCRUB_INTERVAL_RESET
    HV("YL2_SCRUB_INTERVAL_RESET", YL2_SCRUB_INTERVAL_RESET),
#else
    HV_MISSING("YL2_SCRUB_INTERVAL_RESET"),
#endif
#ifdef YL2_BUILD_SETS_LOG2_SHIFT
    HV("YL2_BUILD_SETS_LOG2_SHIFT", YL2_BUILD_SETS_LOG2_SHIFT),
#else
    HV_MISSING("YL2_BUILD_SETS_LOG2_SHIFT"),
#endif
#ifdef YL2_BUILD_SETS_LOG2_MASK
    HV("YL2_BUILD_SETS_LOG2_MASK", YL2_BUILD_SETS_LOG2_MASK),
#else
    HV_MISSING("YL2_BUILD_SETS_LOG2_MASK"),
#endif
#ifdef YL2_BUILD_PREF_EN_SHIFT
    HV("YL2_BUILD_PREF_EN_SHIFT", YL2_BUILD_PREF_EN_SHIFT),
#else
    HV_MISSING("YL2_BUILD_PREF_EN_SHIFT"),
#endif
#ifdef YL2_BUILD_PART_EN_SHIFT
    HV("YL2_BUILD_PART_EN_SHIFT", YL2_BUILD_PART_EN_SHIFT),
#else
    HV_MISSING("YL2_BUILD_PART_EN_SHIFT"),
#endif
#ifdef YL2_BUILD_AMO_EN_SHIFT
    HV("YL2_BUILD_AMO_EN_SHIFT", YL2_BUILD_AMO_EN_SHIFT),
#else
    HV_MISSING("YL2_BUILD_AMO_EN_SHIFT"),
#endif
#ifdef YL2_BUILD_IOP_EN_SHIFT
    HV("YL2_BUILD_IOP_EN_SHIFT", YL2_BUILD_IOP_EN_SHIFT),
#else
    HV_MISSING("YL2_BUILD_IOP_EN_SHIFT"),
#endif
#ifdef YL2_STATUS_INIT_DONE_MASK
    HV("YL2_STATUS_INIT_DONE_MASK", YL2_STATUS_INIT_DONE_MASK),
#else
    HV_MISSING("YL2_STATUS_INIT_DONE_MASK"),
#endif
#ifdef YL2_STATUS_MNT_BUSY_MASK
    HV("YL2_STATUS_MNT_BUSY_MASK", YL2_STATUS_MNT_BUSY_MASK),
#else
    HV_MISSING("YL2_STATUS_MNT_BUSY_MASK"),
#endif
#ifdef YL2_STATUS_FLUSH_BUSY_MASK
    HV("YL2_STATUS_FLUSH_BUSY_MASK", YL2_STATUS_FLUSH_BUSY_MASK),
#else
    HV_MISSING("YL2_STATUS_FLUSH_BUSY_MASK"),
#endif
#ifdef YL2_CLASS_MAP_SHIFT
    HV("YL2_CLASS_MAP_SHIFT(8)", YL2_CLASS_MAP_SHIFT(8)),
#else
    HV_MISSING("YL2_CLASS_MAP_SHIFT(8)"),
#endif
#ifdef YL2_CLASS_MAP_MASK
    HV("YL2_CLASS_MAP_MASK", YL2_CLASS_MAP_MASK),
#else
    HV_MISSING("YL2_CLASS_MAP_MASK"),
#endif
#ifdef YL2_WAY_MASK_WAYS_MASK
    HV("YL2_WAY_MASK_WAYS_MASK", YL2_WAY_MASK_WAYS_MASK),
#else
    HV_MISSING("YL2_WAY_MASK_WAYS_MASK"),
#endif
#ifdef YL2_PREF_CTRL_EN_MASK
    HV("YL2_PREF_CTRL_EN_MASK", YL2_PREF_CTRL_EN_MASK),
#else
    HV_MISSING("YL2_PREF_CTRL_EN_MASK"),
#endif
#ifdef YL2_PREF_CTRL_DEGREE_SHIFT
    HV("YL2_PREF_CTRL_DEGREE_SHIFT", YL2_PREF_CTRL_DEGREE_SHIFT),
#else
    HV_MISSING("YL2_PREF_CTRL_DEGREE_SHIFT"),
#endif
#ifdef YL2_PREF_CTRL_DEGREE_MASK
    HV("YL2_PREF_CTRL_DEGREE_MASK", YL2_PREF_CTRL_DEGREE_MASK),
#else
    HV_MISSING("YL2_PREF_CTRL_DEGREE_MASK"),
#endif
#ifdef YL2_PREF_CTRL_THRESHOLD_SHIFT
    HV("YL2_PREF_CTRL_THRESHOLD_SHIFT", YL2_PREF_CTRL_THRESHOLD_SHIFT),
#else
    HV_MISSING("YL2_PREF_CTRL_THRESHOLD_SHIFT"),
#endif
#ifdef YL2_PREF_CTRL_THRESHOLD_MASK
    HV("YL2_PREF_CTRL_THRESHOLD_MASK", YL2_PREF_CTRL_THRESHOLD_MASK),
#else
    HV_MISSING("YL2_PREF_CTRL_THRESHOLD_MASK"),
#endif
#ifdef YL2_SCRUB_CTRL_EN_MASK
    HV("YL2_SCRUB_CTRL_EN_MASK", YL2_SCRUB_CTRL_EN_MASK),
#else
    HV_MISSING("YL2_SCRUB_CTRL_EN_MASK"),
#endif
#ifdef YL2_SCRUB_INTERVAL_MASK
    HV("YL2_SCRUB_INTERVAL_MASK", YL2_SCRUB_INTERVAL_MASK),
#else
    HV_MISSING("YL2_SCRUB_INTERVAL_MASK"),
#endif
#ifdef YL2_SCRUB_INTERVAL_MIN
    HV("YL2_SCRUB_INTERVAL_MIN", YL2_SCRUB_INTERVAL_MIN),
#else
    HV_MISSING("YL2_SCRUB_INTERVAL_MIN"),
#endif
#ifdef YL2_MNT_ADDR_LO_MASK
    HV("YL2_MNT_ADDR_LO_MASK", YL2_MNT_ADDR_LO_MASK),
#else
    HV_MISSING("YL2_MNT_ADDR_LO_MASK"),
#endif
#ifdef YL2_MNT_ADDR_HI_MASK
    HV("YL2_MNT_ADDR_HI_MASK", YL2_MNT_ADDR_HI_MASK),
#else
    HV_MISSING("YL2_MNT_ADDR_HI_MASK"),
#endif
#ifdef YL2_MNT_SETWAY_BANK_SHIFT
    HV("YL2_MNT_SETWAY_BANK_SHIFT", YL2_MNT_SETWAY_BANK_SHIFT),
#else
    HV_MISSING("YL2_MNT_SETWAY_BANK_SHIFT"),
#endif
#ifdef YL2_MNT_SETWAY_BANK_MASK
    HV("YL2_MNT_SETWAY_BANK_MASK", YL2_MNT_SETWAY_BANK_MASK),
#else
    HV_MISSING("YL2_MNT_SETWAY_BANK_MASK"),
#endif
#ifdef YL2_MNT_SETWAY_SET_SHIFT
    HV("YL2_MNT_SETWAY_SET_SHIFT", YL2_MNT_SETWAY_SET_SHIFT),
#else
    HV_MISSING("YL2_MNT_SETWAY_SET_SHIFT"),
#endif
#ifdef YL2_MNT_SETWAY_SET_MASK
    HV("YL2_MNT_SETWAY_SET_MASK", YL2_MNT_SETWAY_SET_MASK),
#else
    HV_MISSING("YL2_MNT_SETWAY_SET_MASK"),
#endif
#ifdef YL2_MNT_SETWAY_WAY_SHIFT
    HV("YL2_MNT_SETWAY_WAY_SHIFT", YL2_MNT_SETWAY_WAY_SHIFT),
#else
    HV_MISSING("YL2_MNT_SETWAY_WAY_SHIFT"),
#endif
#ifdef YL2_MNT_SETWAY_WAY_MASK
    HV("YL2_MNT_SETWAY_WAY_MASK", YL2_MNT_SETWAY_WAY_MASK),
#else
    HV_MISSING("YL2_MNT_SETWAY_WAY_MASK"),
#endif
#ifdef YL2_MNT_CMD_OP_MASK
    HV("YL2_MNT_CMD_OP_MASK", YL2_MNT_CMD_OP_MASK),
#else
    HV_MISSING("YL2_MNT_CMD_OP_MASK"),
#endif
#ifdef YL2_MNT_CMD_BY_WAY_MASK
    HV("YL2_MNT_CMD_BY_WAY_MASK", YL2_MNT_CMD_BY_WAY_MASK),
#else
    HV_MISSING("YL2_MNT_CMD_BY_WAY_MASK"),
#endif
#ifdef YL2_MNT_OP_CLEAN
    HV("YL2_MNT_OP_CLEAN", YL2_MNT_OP_CLEAN),
#else
    HV_MISSING("YL2_MNT_OP_CLEAN"),
#endif
#ifdef YL2_MNT_OP_INVALIDATE
    HV("YL2_MNT_OP_INVALIDATE", YL2_MNT_OP_INVALIDATE),
#else
    HV_MISSING("YL2_MNT_OP_INVALIDATE"),
#endif
#ifdef YL2_MNT_OP_CLEAN_INVALIDATE
    HV("YL2_MNT_OP_CLEAN_INVALIDATE", YL2_MNT_OP_CLEAN_INVALIDATE),
#else
    HV_MISSING("YL2_MNT_OP_CLEAN_INVALIDATE"),
#endif
#ifdef YL2_FLUSH_CMD_START_MASK
    HV("YL2_FLUSH_CMD_START_MASK", YL2_FLUSH_CMD_START_MASK),
#else
    HV_MISSING("YL2_FLUSH_CMD_START_MASK"),
#endif
#ifdef YL2_COUNTER_CLEAR_ALL_MASK
    HV("YL2_COUNTER_CLEAR_ALL_MASK", YL2_COUNTER_CLEAR_ALL_MASK),
#else
    HV_MISSING("YL2_COUNTER_CLEAR_ALL_MASK"),
#endif
#ifdef YL2_IRQ_DATA_MASK
    HV("YL2_IRQ_DATA_MASK", YL2_IRQ_DATA_MASK),
#else
    HV_MISSING("YL2_IRQ_DATA_MASK"),
#endif
#ifdef YL2_IRQ_FATAL_MASK
    HV("YL2_IRQ_FATAL_MASK", YL2_IRQ_FATAL_MASK),
#else
    HV_MISSING("YL2_IRQ_FATAL_MASK"),
#endif
#ifdef YL2_IRQ_READ_RESPONSE_MASK
    HV("YL2_IRQ_READ_RESPONSE_MASK", YL2_IRQ_READ_RESPONSE_MASK),
#else
    HV_MISSING("YL2_IRQ_READ_RESPONSE_MASK"),
#endif
#ifdef YL2_IRQ_WRITE_RESPONSE_MASK
    HV("YL2_IRQ_WRITE_RESPONSE_MASK", YL2_IRQ_WRITE_RESPONSE_MASK),
#else
    HV_MISSING("YL2_IRQ_WRITE_RESPONSE_MASK"),
#endif
#ifdef YL2_IRQ_OVERFLOW_MASK
    HV("YL2_IRQ_OVERFLOW_MASK", YL2_IRQ_OVERFLOW_MASK),
#else
    HV_MISSING("YL2_IRQ_OVERFLOW_MASK"),
#endif
#ifdef YL2_IRQ_MNT_DONE_MASK
    HV("YL2_IRQ_MNT_DONE_MASK", YL2_IRQ_MNT_DONE_MASK),
#else
    HV_MISSING("YL2_IRQ_MNT_DONE_MASK"),
#endif
#ifdef YL2_IRQ_FLUSH_DONE_MASK
    HV("YL2_IRQ_FLUSH_DONE_MASK", YL2_IRQ_FLUSH_DONE_MASK),
#else
    HV_MISSING("YL2_IRQ_FLUSH_DONE_MASK"),
#endif
#ifdef YL2_IRQ_ALL_MASK
    HV("YL2_IRQ_ALL_MASK", YL2_IRQ_ALL_MASK),
#else
    HV_MISSING("YL2_IRQ_ALL_MASK"),
#endif
#ifdef YL2_ERR_LOG_VALID_MASK
    HV("YL2_ERR_LOG_VALID_MASK", YL2_ERR_LOG_VALID_MASK),
#else
    HV_MISSING("YL2_ERR_LOG_VALID_MASK"),
#endif
#ifdef YL2_ERR_LOG_OVERFLOW_MASK
    HV("YL2_ERR_LOG_OVERFLOW_MASK", YL2_ERR_LOG_OVERFLOW_MASK),
#else
    HV_MISSING("YL2_ERR_LOG_OVERFLOW_MASK"),
#endif
#ifdef YL2_ERR_LOG_KIND_SHIFT
    HV("YL2_ERR_LOG_KIND_SHIFT", YL2_ERR_LOG_KIND_SHIFT),
#else
    HV_MISSING("YL2_ERR_LOG_KIND_SHIFT"),
#endif
#ifdef YL2_ERR_LOG_KIND_MASK
    HV("YL2_ERR_LOG_KIND_MASK", YL2_ERR_LOG_KIND_MASK),
#else
    HV_MISSING("YL2_ERR_LOG_KIND_MASK"),
#endif
#ifdef YL2_ERR_LOG_BANK_SHIFT
    HV("YL2_ERR_LOG_BANK_SHIFT", YL2_ERR_LOG_BANK_SHIFT),
#else
    HV_MISSING("YL2_ERR_LOG_BANK_SHIFT"),
#endif
#ifdef YL2_ERR_LOG_BANK_MASK
    HV("YL2_ERR_LOG_BANK_MASK", YL2_ERR_LOG_BANK_MASK),
#else
    HV_MISSING("YL2_ERR_LOG_BANK_MASK"),
#endif
#ifdef YL2_ERR_LOG_WAY_SHIFT
    HV("YL2_ERR_LOG_WAY_SHIFT", YL2_ERR_LOG_WAY_SHIFT),
#else
    HV_MISSING("YL2_ERR_LOG_WAY_SHIFT"),
#endif
#ifdef YL2_ERR_LOG_WAY_MASK
    HV("YL2_ERR_LOG_WAY_MASK", YL2_ERR_LOG_WAY_MASK),
#else
    HV_MISSING("YL2_ERR_LOG_WAY_MASK"),
#endif
#ifdef YL2_ERR_LOG_BEAT_SHIFT
    HV("YL2_ERR_LOG_BEAT_SHIFT", YL2_ERR_LOG_BEAT_SHIFT),
#else
    HV_MISSING("YL2_ERR_LOG_BEAT_SHIFT"),
#endif
#ifdef YL2_ERR_LOG_BEAT_MASK
    HV("YL2_ERR_LOG_BEAT_MASK", YL2_ERR_LOG_BEAT_MASK),
#else
    HV_MISSING("YL2_ERR_LOG_BEAT_MASK"),
#endif
#ifdef YL2_ERR_LOG_SYNDROME_SHIFT
    HV("YL2_ERR_LOG_SYNDROME_SHIFT", YL2_ERR_LOG_SYNDROME_SHIFT),
#else
    HV_MISSING("YL2_ERR_LOG_SYNDROME_SHIFT"),
#endif
#ifdef YL2_ERR_LOG_SYNDROME_MASK
    HV("YL2_ERR_LOG_SYNDROME_MASK", YL2_ERR_LOG_SYNDROME_MASK),
#else
    HV_MISSING("YL2_ERR_LOG_SYNDROME_MASK"),
#endif
#ifdef YL2_ERR_KIND_DATA
    HV("YL2_ERR_KIND_DATA", YL2_ERR_KIND_DATA),
#else
    HV_MISSING("YL2_ERR_KIND_DATA"),
#endif
#ifdef YL2_ERR_KIND_FATAL
    HV("YL2_ERR_KIND_FATAL", YL2_ERR_KIND_FATAL),
#else
    HV_MISSING("YL2_ERR_KIND_FATAL"),
#endif
#ifdef YL2_ERR_KIND_WRITE_RESPONSE
    HV("YL2_ERR_KIND_WRITE_RESPONSE", YL2_ERR_KIND_WRITE_RESPONSE),
#else
    HV_MISSING("YL2_ERR_KIND_WRITE_RESPONSE"),
#endif
#ifdef YL2_ERR_KIND_READ_RESPONSE
    HV("YL2_ERR_KIND_READ_RESPONSE", YL2_ERR_KIND_READ_RESPONSE),
#else
    HV_MISSING("YL2_ERR_KIND_READ_RESPONSE"),
#endif
#ifdef YL2_ERR_ADDR_HI_MASK
    HV("YL2_ERR_ADDR_HI_MASK", YL2_ERR_ADDR_HI_MASK),
#else
    HV_MISSING("YL2_ERR_ADDR_HI_MASK"),
#endif
#ifdef YL2_ERR_SET_MASK
    HV("YL2_ERR_SET_MASK", YL2_ERR_SET_MASK),
#else
    HV_MISSING("YL2_ERR_SET_MASK"),
#endif
#ifdef YL2_ERR_LOST_HI_MASK
    HV("YL2_ERR_LOST_HI_MASK", YL2_ERR_LOST_HI_MASK),
#else
    HV_MISSING("YL2_ERR_LOST_HI_MASK"),
#endif
#ifdef YL2_ERR_LOST_VALID
    HV("YL2_ERR_LOST_VALID", YL2_ERR_LOST_VALID),
#else
    HV_MISSING("YL2_ERR_LOST_VALID"),
#endif
#ifdef YL2_CNT_HI_MASK
    HV("YL2_CNT_HI_MASK", YL2_CNT_HI_MASK),
#else
    HV_MISSING("YL2_CNT_HI_MASK"),
#endif
#ifdef YL2_EVT_READ_HIT
    HV("YL2_EVT_READ_HIT", YL2_EVT_READ_HIT),
#else
    HV_MISSING("YL2_EVT_READ_HIT"),
#endif
#ifdef YL2_EVT_MISS
    HV("YL2_EVT_MISS", YL2_EVT_MISS),
#else
    HV_MISSING("YL2_EVT_MISS"),
#endif
#ifdef YL2_EVT_L1_EVICT
    HV("YL2_EVT_L1_EVICT", YL2_EVT_L1_EVICT),
#else
    HV_MISSING("YL2_EVT_L1_EVICT"),
#endif
#ifdef YL2_EVT_WRITEBACK
    HV("YL2_EVT_WRITEBACK", YL2_EVT_WRITEBACK),
#else
    HV_MISSING("YL2_EVT_WRITEBACK"),
#endif
#ifdef YL2_EVT_SNOOP
    HV("YL2_EVT_SNOOP", YL2_EVT_SNOOP),
#else
    HV_MISSING("YL2_EVT_SNOOP"),
#endif
#ifdef YL2_EVT_BACK_INVAL
    HV("YL2_EVT_BACK_INVAL", YL2_EVT_BACK_INVAL),
#else
    HV_MISSING("YL2_EVT_BACK_INVAL"),
#endif
#ifdef YL2_EVT_PARK
    HV("YL2_EVT_PARK", YL2_EVT_PARK),
#else
    HV_MISSING("YL2_EVT_PARK"),
#endif
#ifdef YL2_EVT_PREF_ISSUED
    HV("YL2_EVT_PREF_ISSUED", YL2_EVT_PREF_ISSUED),
#else
    HV_MISSING("YL2_EVT_PREF_ISSUED"),
#endif
#ifdef YL2_EVT_PREF_DROPPED
    HV("YL2_EVT_PREF_DROPPED", YL2_EVT_PREF_DROPPED),
#else
    HV_MISSING("YL2_EVT_PREF_DROPPED"),
#endif
#ifdef YL2_EVT_TAG_CORR
    HV("YL2_EVT_TAG_CORR", YL2_EVT_TAG_CORR),
#else
    HV_MISSING("YL2_EVT_TAG_CORR"),
#endif
#ifdef YL2_EVT_TAG_UNCORR
    HV("YL2_EVT_TAG_UNCORR", YL2_EVT_TAG_UNCORR),
#else
    HV_MISSING("YL2_EVT_TAG_UNCORR"),
#endif
#ifdef YL2_EVT_STATE_CORR
    HV("YL2_EVT_STATE_CORR", YL2_EVT_STATE_CORR),
#else
    HV_MISSING("YL2_EVT_STATE_CORR"),
#endif
#ifdef YL2_EVT_STATE_UNCORR
    HV("YL2_EVT_STATE_UNCORR", YL2_EVT_STATE_UNCORR),
#else
    HV_MISSING("YL2_EVT_STATE_UNCORR"),
#endif
#ifdef YL2_EVT_DATA_CORR
    HV("YL2_EVT_DATA_CORR", YL2_EVT_DATA_CORR),
#else
    HV_MISSING("YL2_EVT_DATA_CORR"),
#endif
#ifdef YL2_EVT_DATA_UNCORR
    HV("YL2_EVT_DATA_UNCORR", YL2_EVT_DATA_UNCORR),
#else
    HV_MISSING("YL2_EVT_DATA_UNCORR"),
#endif
#endif
    {NULL, 0, 0}};

// fields and values of the specification, by the header's names
typedef struct {
  const char *name;
  long value;
} spec_field_t;

static const spec_field_t spec_fields[] = {
    {"YL2_CNT_BASE", 0x200},
    {"YL2_CNT_BANK_STRIDE", 0x80},
    {"YL2_CNT_STRIDE", 8},
    {"YL2_CNT_LO(3, 14)", 0x3F0},
    {"YL2_CNT_HI(1, 2)", 0x294},
    {"YL2_IDENT_VALUE", 0x594C3201},
    {"YL2_PREF_CTRL_RESET", 0x1821},
    {"YL2_SCRUB_INTERVAL_RESET", 0x10000},
    {"YL2_BUILD_SETS_LOG2_SHIFT", 0},
    {"YL2_BUILD_SETS_LOG2_MASK", 0x1F},
    {"YL2_BUILD_PREF_EN_SHIFT", 8},
    {"YL2_BUILD_PART_EN_SHIFT", 9},
    {"YL2_BUILD_AMO_EN_SHIFT", 10},
    {"YL2_BUILD_IOP_EN_SHIFT", 11},
    {"YL2_STATUS_INIT_DONE_MASK", 0x1},
    {"YL2_STATUS_MNT_BUSY_MASK", 0x2},
    {"YL2_STATUS_FLUSH_BUSY_MASK", 0x4},
    {"YL2_CLASS_MAP_SHIFT(8)", 16},
    {"YL2_CLASS_MAP_MASK", 0x3FFFF},
    {"YL2_WAY_MASK_WAYS_MASK", 0xFFFF},
    {"YL2_PREF_CTRL_EN_MASK", 0x1},
    {"YL2_PREF_CTRL_DEGREE_SHIFT", 4},
    {"YL2_PREF_CTRL_DEGREE_MASK", 0xF0},
    {"YL2_PREF_CTRL_THRESHOLD_SHIFT", 8},
    {"YL2_PREF_CTRL_THRESHOLD_MASK", 0x3F00},
    {"YL2_SCRUB_CTRL_EN_MASK", 0x1},
    {"YL2_SCRUB_INTERVAL_MASK", 0xFFFFFF},
    {"YL2_SCRUB_INTERVAL_MIN", 64},
    {"YL2_MNT_ADDR_LO_MASK", 0xFFFFFFC0},
    {"YL2_MNT_ADDR_HI_MASK", 0xFFFF},
    {"YL2_MNT_SETWAY_BANK_SHIFT", 0},
    {"YL2_MNT_SETWAY_BANK_MASK", 0x3},
    {"YL2_MNT_SETWAY_SET_SHIFT", 4},
    {"YL2_MNT_SETWAY_SET_MASK", 0x1FF0},
    {"YL2_MNT_SETWAY_WAY_SHIFT", 16},
    {"YL2_MNT_SETWAY_WAY_MASK", 0xF0000},
    {"YL2_MNT_CMD_OP_MASK", 0x3},
    {"YL2_MNT_CMD_BY_WAY_MASK", 0x10},
    {"YL2_MNT_OP_CLEAN", 1},
    {"YL2_MNT_OP_INVALIDATE", 2},
    {"YL2_MNT_OP_CLEAN_INVALIDATE", 3},
    {"YL2_FLUSH_CMD_START_MASK", 0x1},
    {"YL2_COUNTER_CLEAR_ALL_MASK", 0x1},
    {"YL2_IRQ_DATA_MASK", 0x1},
    {"YL2_IRQ_FATAL_MASK", 0x2},
    {"YL2_IRQ_READ_RESPONSE_MASK", 0x4},
    {"YL2_IRQ_WRITE_RESPONSE_MASK", 0x8},
    {"YL2_IRQ_OVERFLOW_MASK", 0x10},
    {"YL2_IRQ_MNT_DONE_MASK", 0x20},
    {"YL2_IRQ_FLUSH_DONE_MASK", 0x40},
    {"YL2_IRQ_ALL_MASK", 0x7F},
    {"YL2_ERR_LOG_VALID_MASK", 0x1},
    {"YL2_ERR_LOG_OVERFLOW_MASK", 0x2},
    {"YL2_ERR_LOG_KIND_SHIFT", 4},
    {"YL2_ERR_LOG_KIND_MASK", 0xF0},
    {"YL2_ERR_LOG_BANK_SHIFT", 8},
    {"YL2_ERR_LOG_BANK_MASK", 0x300},
    {"YL2_ERR_LOG_WAY_SHIFT", 10},
    {"YL2_ERR_LOG_WAY_MASK", 0x3C00},
    {"YL2_ERR_LOG_BEAT_SHIFT", 14},
    {"YL2_ERR_LOG_BEAT_MASK", 0x4000},
    {"YL2_ERR_LOG_SYNDROME_SHIFT", 16},
    {"YL2_ERR_LOG_SYNDROME_MASK", 0xFFFF0000},
    {"YL2_ERR_KIND_DATA", 1},
    {"YL2_ERR_KIND_FATAL", 3},
    {"YL2_ERR_KIND_WRITE_RESPONSE", 4},
    {"YL2_ERR_KIND_READ_RESPONSE", 5},
    {"YL2_ERR_ADDR_HI_MASK", 0xFFFF},
    {"YL2_ERR_SET_MASK", 0x1FF},
    {"YL2_ERR_LOST_HI_MASK", 0xFFFF},
    {"YL2_ERR_LOST_VALID", 0x80000000u},
    {"YL2_CNT_HI_MASK", 0xFFFF},
    {"YL2_EVT_READ_HIT", 0},
    {"YL2_EVT_MISS", 1},
    {"YL2_EVT_L1_EVICT", 2},
    {"YL2_EVT_WRITEBACK", 3},
    {"YL2_EVT_SNOOP", 4},
    {"YL2_EVT_BACK_INVAL", 5},
    {"YL2_EVT_PARK", 6},
    {"YL2_EVT_PREF_ISSUED", 7},
    {"YL2_EVT_PREF_DROPPED", 8},
    {"YL2_EVT_TAG_CORR", 9},
    {"YL2_EVT_TAG_UNCORR", 10},
    {"YL2_EVT_STATE_CORR", 11},
    {"YL2_EVT_STATE_UNCORR", 12},
    {"YL2_EVT_DATA_CORR", 13},
    {"YL2_EVT_DATA_UNCORR", 14},
    {NULL, 0}};

static const header_value_t *header_find(const char *name) {
  for (int i = 0; header_values[i].name; i++)
    if (strcmp(header_values[i].name, name) == 0) return &header_values[i];
  return NULL;
}

#ifdef __cplusplus
extern "C" {
#endif

int yl2_csr_header_present(void) { return CSR_HEADER; }

// every offset and field of the header against the specification; returns the mismatches
int yl2_csr_header_check(void) {
  int bad = 0;
  if (!CSR_HEADER) {
    printf("ERROR register header sw/yl2_regs.h not found\n");
    return 1;
  }
  for (int i = 0; i < SPEC_REGS; i++) {
    const header_value_t *value = header_find(spec_regs[i].name);
    if (!value || !value->present) {
      printf("ERROR register header has no offset for %s\n", spec_regs[i].name);
      bad++;
    } else if (value->value != spec_regs[i].offset) {
      printf("ERROR register header puts %s at 0x%03lx, the specification at 0x%03x\n",
             spec_regs[i].name, value->value, spec_regs[i].offset);
      bad++;
    }
  }
  for (int i = 0; spec_fields[i].name; i++) {
    const header_value_t *value = header_find(spec_fields[i].name);
    if (!value || !value->present) {
      printf("ERROR register header has no value for %s\n", spec_fields[i].name);
      bad++;
    } else if (value->value != spec_fields[i].value) {
      printf("ERROR register header gives %s = %ld, the specification %ld\n", spec_fields[i].name,
             value->value, spec_fields[i].value);
      bad++;
    }
  }
  return bad;
}

// offset of a register as the header gives it, or the specification's without a header
int yl2_csr_offset(const char *name) {
  const header_value_t *value = header_find(name);
  if (value && value->present) return (int)value->value;
  for (int i = 0; i < SPEC_REGS; i++)
    if (strcmp(spec_regs[i].name, name) == 0) return CSR_HEADER ? -1 : spec_regs[i].offset;
  return -1;
}

int yl2_csr_counter_offset(int bank, int event, int high) {
  const header_value_t *base = header_find("YL2_CNT_BASE");
  const header_value_t *bank_stride = header_find("YL2_CNT_BANK_STRIDE");
  const header_value_t *stride = header_find("YL2_CNT_STRIDE");
  int offset;
  if (base && base->present && bank_stride && bank_stride->present && stride && stride->present)
    offset = (int)(base->value + bank * bank_stride->value + event * stride->value);
  else
    offset = COUNTER_BASE + bank * COUNTER_BANK_STRIDE + event * COUNTER_STRIDE;
  return offset + (high ? 4 : 0);
}

int yl2_csr_count(void) { return SPEC_REGS; }

const char *yl2_csr_name_at(int index) {
  return index >= 0 && index < SPEC_REGS ? spec_regs[index].name : "";
}

int yl2_csr_access_at(int index) {
  return index >= 0 && index < SPEC_REGS ? spec_regs[index].access : ACC_RO;
}

// value read after the walk, for the given build
int yl2_csr_reset_at(int index, int sets_log2, int pref_en, int part_en, int amo_en, int iop_en) {
  const reg_t *reg;
  if (index < 0 || index >= SPEC_REGS) return 0;
  reg = &spec_regs[index];
  if (strcmp(reg->name, "BUILD") == 0)
    return (int)((uint32_t)sets_log2 | (uint32_t)pref_en << 8 | (uint32_t)part_en << 9 |
                 (uint32_t)amo_en << 10 | (uint32_t)iop_en << 11);
  if (strcmp(reg->name, "PREF_CTRL") == 0 && !pref_en) return 0;
  return (int)reg->reset;
}

// bits a write changes, for the given build
int yl2_csr_writable_at(int index, int pref_en, int part_en) {
  const reg_t *reg;
  if (index < 0 || index >= SPEC_REGS) return 0;
  reg = &spec_regs[index];
  if (!part_en && (strcmp(reg->name, "CLASS_MAP") == 0 || strncmp(reg->name, "WAY_MASK", 8) == 0))
    return 0;
  if (!pref_en && strcmp(reg->name, "PREF_CTRL") == 0) return 0;
  return (int)reg->writable;
}

// an offset is mapped if it is a register or a counter half of events 0 to 14
int yl2_csr_mapped(int offset) {
  for (int i = 0; i < SPEC_REGS; i++)
    if (spec_regs[i].offset == offset) return 1;
  if (offset >= COUNTER_BASE && offset < COUNTER_BASE + BANKS * COUNTER_BANK_STRIDE) {
    int within = (offset - COUNTER_BASE) % COUNTER_BANK_STRIDE;
    return (offset & 3) == 0 && within / COUNTER_STRIDE < COUNTERS;
  }
  return 0;
}

#ifdef __cplusplus
}
#endif
