/* ============================================================================
 * tb_brn_regs.c : register header against the register table
 * ============================================================================ */

#include <stdio.h>

#include "brn_regs.h"

struct reg_row {
  const char *name;
  unsigned long header_offset;
  unsigned long spec_offset;
};

struct value_row {
  const char *name;
  unsigned long header_value;
  unsigned long spec_value;
};

static int failures;
static int checks;

static void expect(const char *test, const char *name, unsigned long got, unsigned long want) {
  ++checks;
  if (got != want) {
    ++failures;
    printf("  %s: %s is 0x%lx, expected 0x%lx\n", test, name, got, want);
  }
}

static void report(const char *test, int failures_before) {
  if (failures == failures_before)
    printf("PASS %s\n", test);
  else
    printf("FAIL %s: %d mismatches\n", test, failures - failures_before);
}

/* Offsets as listed in the register map table */
static const struct reg_row offsets[] = {
    {"ID", BRN_REG_ID, 0x000},
    {"VERSION", BRN_REG_VERSION, 0x004},
    {"STATUS", BRN_REG_STATUS, 0x008},
    {"CTRL", BRN_REG_CTRL, 0x00C},
    {"IRQ_STATUS", BRN_REG_IRQ_STATUS, 0x010},
    {"IRQ_ENABLE", BRN_REG_IRQ_ENABLE, 0x014},
    {"COMMAND", BRN_REG_COMMAND, 0x018},
    {"SPI_DIV", BRN_REG_SPI_DIV, 0x01C},
    {"FLASH_TIMEOUT", BRN_REG_FLASH_TIMEOUT, 0x020},
    {"PERIOD_LEN", BRN_REG_PERIOD_LEN, 0x024},
    {"PERIOD_NUM", BRN_REG_PERIOD_NUM, 0x028},
    {"PPS_TOL", BRN_REG_PPS_TOL, 0x02C},
    {"TIME_LOAD_LO", BRN_REG_TIME_LOAD_LO, 0x030},
    {"TIME_LOAD_HI", BRN_REG_TIME_LOAD_HI, 0x034},
    {"TIME_CTRL", BRN_REG_TIME_CTRL, 0x038},
    {"MTIME_LO", BRN_REG_MTIME_LO, 0x03C},
    {"MTIME_HI", BRN_REG_MTIME_HI, 0x040},
    {"LOCAL_TICK", BRN_REG_LOCAL_TICK, 0x044},
    {"PPS_STATUS", BRN_REG_PPS_STATUS, 0x048},
    {"WDOG_LIMIT", BRN_REG_WDOG_LIMIT, 0x04C},
    {"WDOG_KICK", BRN_REG_WDOG_KICK, 0x050},
    {"CHAN_EN", BRN_REG_CHAN_EN, 0x054},
    {"RAIL_EN", BRN_REG_RAIL_EN, 0x058},
    {"RAIL_STATUS", BRN_REG_RAIL_STATUS, 0x05C},
    {"LATCHUP_MASK", BRN_REG_LATCHUP_MASK, 0x060},
    {"BANK0_RECORD", BRN_REG_BANK0_RECORD, 0x064},
    {"BANK1_RECORD", BRN_REG_BANK1_RECORD, 0x068},
    {"BOOT_STATUS", BRN_REG_BOOT_STATUS, 0x06C},
    {"LOG_DROPPED", BRN_REG_LOG_DROPPED, 0x070},
    {"ACT_TICKS", BRN_REG_ACT_TICKS, 0x074},
    {"ACT_FEAT", BRN_REG_ACT_FEAT, 0x078},
    {"ACT_BNN", BRN_REG_ACT_BNN, 0x07C},
    {"ACT_HIST", BRN_REG_ACT_HIST, 0x080},
    {"ACT_TLM", BRN_REG_ACT_TLM, 0x084},
    {"ACT_CFG", BRN_REG_ACT_CFG, 0x088},
    {"SEL_NETWORK", BRN_REG_SEL_NETWORK, 0x08C},
    {"SEL_QUEUE", BRN_REG_SEL_QUEUE, 0x090},
    {"SEL_COUNTERS", BRN_REG_SEL_COUNTERS, 0x094},
    {"ACT_CLEAR", BRN_REG_ACT_CLEAR, 0x098},
    {"SCRUB_STATUS", BRN_REG_SCRUB_STATUS, 0x09C},
    {"RAIL_DELTA0", BRN_REG_RAIL_DELTA(0), 0x0A0},
    {"RAIL_DELTA3", BRN_REG_RAIL_DELTA(3), 0x0AC},
    {"RAIL_ON_STEP0", BRN_REG_RAIL_ON_STEP(0), 0x0B0},
    {"RAIL_ON_STEP3", BRN_REG_RAIL_ON_STEP(3), 0x0BC},
    {"RAIL_CHMASK0", BRN_REG_RAIL_CHMASK(0), 0x0C0},
    {"RAIL_CHMASK3", BRN_REG_RAIL_CHMASK(3), 0x0CC},
    {"CHAN_STEP0", BRN_REG_CHAN_STEP(0), 0x0D0},
    {"CHAN_STEP7", BRN_REG_CHAN_STEP(7), 0x0EC},
    {"RAIL_TOL", BRN_REG_RAIL_TOL, 0x0F0},
    {"RAIL_HOLDOFF", BRN_REG_RAIL_HOLDOFF, 0x0F4},
    {"RAIL_SETTLE", BRN_REG_RAIL_SETTLE, 0x0F8},
    {"RAIL_MASK_TIME", BRN_REG_RAIL_MASK_TIME, 0x0FC},
    {"RAIL_WINDOW", BRN_REG_RAIL_WINDOW, 0x100},
    {"RAIL_BASE_SHIFT", BRN_REG_RAIL_BASE_SHIFT, 0x104},
    {"SCRUB_PASS_TICKS", BRN_REG_SCRUB_PASS_TICKS, 0x108},
    {"SCRUB_PASSES", BRN_REG_SCRUB_PASSES, 0x10C},
    {"MEM_ERR0", BRN_REG_MEM_ERR(0), 0x110},
    {"MEM_ERR9", BRN_REG_MEM_ERR(9), 0x134},
    {"SCRUB_PERIOD", BRN_REG_SCRUB_PERIOD, 0x138},
    {"FLASH_CRC", BRN_REG_FLASH_CRC, 0x140},
    {"UPLOAD_STATUS", BRN_REG_UPLOAD_STATUS, 0x144},
    {"RAW_RATE", BRN_REG_RAW_RATE, 0x150},
    {"RAW_BURST", BRN_REG_RAW_BURST, 0x154},
    {"HK_PERIOD", BRN_REG_HK_PERIOD, 0x158},
    {"RAW_SENT_TOTAL", BRN_REG_RAW_SENT_TOTAL, 0x15C},
    {"RAW_DROPPED_TOTAL", BRN_REG_RAW_DROPPED_TOTAL, 0x160},
    {"HK_SKIPPED", BRN_REG_HK_SKIPPED, 0x164},
    {"HIGH_WATER", BRN_REG_HIGH_WATER, 0x168},
    {"PAGE_BUFFER", BRN_REG_PAGE_BUFFER, 0x400},
    {"page buffer", BRN_REG_PAGE_BUFFER, 0x400},
};

/* Reset values and fixed contents from the register map table */
static const struct value_row resets[] = {
    {"ID", BRN_ID_VALUE, 0x42524E4E},
    {"VERSION", BRN_VERSION_VALUE, 0x00010000},
    {"CTRL", BRN_CTRL_RESET, 0},
    {"IRQ_ENABLE", BRN_IRQ_ENABLE_RESET, 0},
    {"SPI_DIV", BRN_SPI_DIV_RESET, 1},
    {"FLASH_TIMEOUT", BRN_FLASH_TIMEOUT_RESET, 512},
    {"PERIOD_LEN", BRN_PERIOD_LEN_RESET, 10},
    {"PPS_TOL", BRN_PPS_TOL_RESET, 6400},
    {"WDOG_LIMIT", BRN_WDOG_LIMIT_RESET, 60},
    {"CHAN_EN", BRN_CHAN_EN_RESET, 0},
    {"RAIL_EN", BRN_RAIL_EN_RESET, 0},
    {"RAIL_DELTA", BRN_RAIL_DELTA_RESET, 200},
    {"RAIL_ON_STEP", BRN_RAIL_ON_STEP_RESET, 0},
    {"RAIL_CHMASK0", BRN_RAIL_CHMASK0_RESET, 0x003F},
    {"RAIL_CHMASK1", BRN_RAIL_CHMASK1_RESET, 0x0FC0},
    {"RAIL_CHMASK2", BRN_RAIL_CHMASK2_RESET, 0x3000},
    {"RAIL_CHMASK3", BRN_RAIL_CHMASK3_RESET, 0xC000},
    {"CHAN_STEP", BRN_CHAN_STEP_RESET, 0},
    {"RAIL_TOL", BRN_RAIL_TOL_RESET, 32},
    {"RAIL_HOLDOFF", BRN_RAIL_HOLDOFF_RESET, 10},
    {"RAIL_SETTLE", BRN_RAIL_SETTLE_RESET, 200},
    {"RAIL_MASK_TIME", BRN_RAIL_MASK_TIME_RESET, 500},
    {"RAIL_WINDOW", BRN_RAIL_WINDOW_RESET, 60},
    {"RAIL_BASE_SHIFT", BRN_RAIL_BASE_SHIFT_RESET, 4},
    {"RAW_RATE", BRN_RAW_RATE_RESET, 10},
    {"RAW_BURST", BRN_RAW_BURST_RESET, 16},
    {"HK_PERIOD", BRN_HK_PERIOD_RESET, 0},
};

/* Field positions, opcodes and codes from the field tables */
static const struct value_row fields[] = {
    {"STATUS.INIT_DONE", BRN_STATUS_INIT_DONE, 1ul << 0},
    {"STATUS.ACTIVE", BRN_STATUS_ACTIVE, 1ul << 1},
    {"STATUS.SAFE_MODE", BRN_STATUS_SAFE_MODE, 1ul << 2},
    {"STATUS.CFG_BUSY", BRN_STATUS_CFG_BUSY, 1ul << 3},
    {"STATUS.SOURCE", BRN_STATUS_SOURCE_MASK, 0x30},
    {"STATUS.PAUSED", BRN_STATUS_PAUSED, 1ul << 6},
    {"STATUS.PARITY", BRN_STATUS_PARITY, 1ul << 7},
    {"STATUS.BANK", BRN_STATUS_BANK, 1ul << 8},
    {"STATUS.SWAP_PENDING", BRN_STATUS_SWAP_PENDING, 1ul << 9},
    {"STATUS.DEFERRED", BRN_STATUS_DEFERRED, 1ul << 10},
    {"CTRL.WDOG_EN", BRN_CTRL_WDOG_EN, 1ul << 0},
    {"CTRL.LOG_EN", BRN_CTRL_LOG_EN, 1ul << 1},
    {"CTRL.RAW_EN", BRN_CTRL_RAW_EN, 1ul << 2},
    {"STATUS.SCRUB_SLOW", BRN_STATUS_SCRUB_SLOW, 1ul << 11},
    {"STATUS.UPLOAD_BUSY", BRN_STATUS_UPLOAD_BUSY, 1ul << 12},
    {"IRQ.SCRUB_SLOW", BRN_IRQ_SCRUB_SLOW, 1ul << 8},
    {"IRQ.UPLOAD_DONE", BRN_IRQ_UPLOAD_DONE, 1ul << 9},
    {"IRQ_ALL", BRN_IRQ_ALL, 0x3FF},
    {"ERASE", BRN_CMD_ERASE, 0x20},
    {"PROGRAM", BRN_CMD_PROGRAM, 0x21},
    {"STAGE", BRN_CMD_STAGE, 0x22},
    {"FLASH_CRC", BRN_CMD_FLASH_CRC, 0x23},
    {"HIGH_WATER.SLOT", BRN_HIGH_WATER_SLOT_MASK, 0x1F00},
    {"HIGH_WATER.QUEUE", BRN_HIGH_WATER_QUEUE_MASK, 0x1F},
    {"IRQ.WATCHDOG", BRN_IRQ_WATCHDOG, 1ul << 0},
    {"IRQ.BOOT_DONE", BRN_IRQ_BOOT_DONE, 1ul << 1},
    {"IRQ.SAFE_MODE", BRN_IRQ_SAFE_MODE, 1ul << 2},
    {"IRQ.RAIL_OFF", BRN_IRQ_RAIL_OFF, 1ul << 3},
    {"IRQ.LOG_DROP", BRN_IRQ_LOG_DROP, 1ul << 4},
    {"IRQ.PPS_JUMP", BRN_IRQ_PPS_JUMP, 1ul << 5},
    {"IRQ.WEIGHT_UE", BRN_IRQ_WEIGHT_UE, 1ul << 6},
    {"IRQ.HIST_READY", BRN_IRQ_HIST_READY, 1ul << 7},
    {"REBOOT", BRN_CMD_REBOOT, 0x01},
    {"RAIL_CLEAR", BRN_CMD_RAIL_CLEAR, 0x10},
    {"RAIL_NOTICE", BRN_CMD_RAIL_NOTICE, 0x11},
    {"COMMAND(RAIL_NOTICE, 2, 0x123)", BRN_COMMAND(BRN_CMD_RAIL_NOTICE, 2, 0x123), 0x01230211},
    {"SPI_DIV mask", BRN_SPI_DIV_MASK, 0xF},
    {"FLASH_TIMEOUT mask", BRN_FLASH_TIMEOUT_MASK, 0xFFFF},
    {"PERIOD_LEN mask", BRN_PERIOD_LEN_MASK, 0x3F},
    {"PPS_TOL mask", BRN_PPS_TOL_MASK, 0xFFFFFF},
    {"TIME_CTRL.ARM", BRN_TIME_CTRL_ARM, 1},
    {"WDOG_LIMIT mask", BRN_WDOG_LIMIT_MASK, 0xFF},
    {"CHAN_EN mask", BRN_CHAN_EN_MASK, 0xFFFF},
    {"RAIL_EN mask", BRN_RAIL_EN_MASK, 0xF},
    {"PPS_STATUS jumps", BRN_PPS_STATUS_JUMPS_MASK, 0xFFFF},
    {"PPS_STATUS seen", BRN_PPS_STATUS_SEEN, 1ul << 16},
    {"RAIL_STATUS state 2", BRN_RAIL_STATUS_STATE_MASK(2), 0x700},
    {"RAIL_STATUS dead 3", BRN_RAIL_STATUS_DEAD_BIT(3), 1ul << 19},
    {"rail state DEAD", BRN_RAIL_STATE_DEAD, 5},
    {"rail state HOLDOFF", BRN_RAIL_STATE_HOLDOFF, 4},
    {"bank source", BRN_BANK_SOURCE_MASK, 0x3},
    {"bank intact", BRN_BANK_INTACT, 1ul << 2},
    {"bank bad", BRN_BANK_BAD, 1ul << 3},
    {"bank version", BRN_BANK_VERSION_MASK, 0xFFFF0000},
    {"UPLOAD_STATUS command", BRN_UPLOAD_COMMAND_MASK, 0x7},
    {"UPLOAD_STATUS busy", BRN_UPLOAD_BUSY, 1ul << 3},
    {"UPLOAD_STATUS result", BRN_UPLOAD_RESULT_MASK, 0x70},
    {"UPLOAD_STATUS value", BRN_UPLOAD_VALUE_MASK, 0xFFFF0000},
    {"upload PROGRAM", BRN_UPLOAD_CMD_PROGRAM, 2},
    {"boot result A", BRN_BOOT_RESULT_A_MASK, 0x7},
    {"boot result B", BRN_BOOT_RESULT_B_MASK, 0x70},
    {"boot safe mode", BRN_BOOT_SAFE_MODE, 1ul << 8},
    {"boot done", BRN_BOOT_DONE, 1ul << 9},
    {"boot flash time-out", BRN_BOOT_FLASH_TIMEOUT, 5},
    {"scrub uncorrectable", BRN_SCRUB_UNCORRECTABLE_MASK, 0xFFFF0000},
    {"CHAN_STEP odd", BRN_CHAN_STEP_ODD_MASK, 0x0FFF0000},
    {"RAIL_HOLDOFF mask", BRN_RAIL_HOLDOFF_MASK, 0x7F},
    {"source safe set", BRN_SOURCE_SAFE, 3},
    {"SLVERR", BRN_RESP_SLVERR, 2},
    {"PPS_JUMP", BRN_EV_PPS_JUMP, 0x01},
    {"TIME_LOADED", BRN_EV_TIME_LOADED, 0x02},
    {"WATCHDOG", BRN_EV_WATCHDOG, 0x03},
    {"BOUNDARY_DEFER", BRN_EV_BOUNDARY_DEFER, 0x04},
    {"FSM_RECOVER", BRN_EV_FSM_RECOVER, 0x05},
    {"ACTIVATE", BRN_EV_ACTIVATE, 0x14},
    {"RAIL_PERM_OFF", BRN_EV_RAIL_PERM_OFF, 0x22},
    {"CLOSE_FLUSH", BRN_EV_CLOSE_FLUSH, 0x31},
    {"TABLE_UE", BRN_EV_TABLE_UE, 0x41},
    {"LOG_OVERFLOW", BRN_EV_LOG_OVERFLOW, 0xFF},
};

/* Ranges from the register map table */
static const struct value_row ranges[] = {
    {"FLASH_TIMEOUT min", BRN_FLASH_TIMEOUT_MIN, 1},      {"FLASH_TIMEOUT max", BRN_FLASH_TIMEOUT_MAX, 65535},
    {"PERIOD_LEN min", BRN_PERIOD_LEN_MIN, 1},            {"PERIOD_LEN max", BRN_PERIOD_LEN_MAX, 60},
    {"PPS_TOL min", BRN_PPS_TOL_MIN, 1},                  {"PPS_TOL max", BRN_PPS_TOL_MAX, 1000000},
    {"WDOG_LIMIT min", BRN_WDOG_LIMIT_MIN, 1},            {"WDOG_LIMIT max", BRN_WDOG_LIMIT_MAX, 255},
    {"RAIL_HOLDOFF min", BRN_RAIL_HOLDOFF_MIN, 1},        {"RAIL_HOLDOFF max", BRN_RAIL_HOLDOFF_MAX, 100},
    {"RAIL_SETTLE min", BRN_RAIL_SETTLE_MIN, 1},          {"RAIL_SETTLE max", BRN_RAIL_SETTLE_MAX, 4095},
    {"RAIL_MASK_TIME min", BRN_RAIL_MASK_TIME_MIN, 1},    {"RAIL_MASK_TIME max", BRN_RAIL_MASK_TIME_MAX, 4095},
    {"RAIL_WINDOW min", BRN_RAIL_WINDOW_MIN, 1},          {"RAIL_WINDOW max", BRN_RAIL_WINDOW_MAX, 255},
    {"RAIL_BASE_SHIFT min", BRN_RAIL_BASE_SHIFT_MIN, 1},  {"RAIL_BASE_SHIFT max", BRN_RAIL_BASE_SHIFT_MAX, 8},
    {"RAW_RATE min", BRN_RAW_RATE_MIN, 0},                {"RAW_RATE max", BRN_RAW_RATE_MAX, 65535},
    {"RAW_BURST min", BRN_RAW_BURST_MIN, 1},              {"RAW_BURST max", BRN_RAW_BURST_MAX, 255},
    {"HK_PERIOD min", BRN_HK_PERIOD_MIN, 0},              {"HK_PERIOD max", BRN_HK_PERIOD_MAX, 255},
};

#define COUNT(table) (sizeof(table) / sizeof((table)[0]))

int main(void) {
  size_t index;
  int before;
  unsigned r;

  before = failures;
  for (index = 0; index < COUNT(offsets); ++index)
    expect("offsets", offsets[index].name, offsets[index].header_offset, offsets[index].spec_offset);
  for (r = 0; r < BRN_NUM_RAILS; ++r) {
    expect("offsets", "RAIL_DELTA(r)", BRN_REG_RAIL_DELTA(r), 0x0A0ul + 4ul * r);
    expect("offsets", "RAIL_ON_STEP(r)", BRN_REG_RAIL_ON_STEP(r), 0x0B0ul + 4ul * r);
    expect("offsets", "RAIL_CHMASK(r)", BRN_REG_RAIL_CHMASK(r), 0x0C0ul + 4ul * r);
  }
  for (r = 0; r < BRN_NUM_CHAN_STEP_REGS; ++r)
    expect("offsets", "CHAN_STEP(i)", BRN_REG_CHAN_STEP(r), 0x0D0ul + 4ul * r);
  for (index = 0; index < COUNT(offsets); ++index)
    expect("offsets", "word alignment", offsets[index].header_offset & 3ul, 0);
  report("header_offsets", before);

  before = failures;
  for (index = 0; index < COUNT(resets); ++index)
    expect("resets", resets[index].name, resets[index].header_value, resets[index].spec_value);
  report("header_reset_values", before);

  before = failures;
  for (index = 0; index < COUNT(fields); ++index)
    expect("fields", fields[index].name, fields[index].header_value, fields[index].spec_value);
  for (index = 0; index < COUNT(ranges); ++index)
    expect("ranges", ranges[index].name, ranges[index].header_value, ranges[index].spec_value);
  report("header_fields", before);

  printf("%d checks, %d failed\n", checks, failures);
  return failures == 0 && checks > 0 ? 0 : 1;
}
