// APB register test of cll_regs, driven through the software header

#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_cll_regs.h"
#include "verilated.h"

extern "C" {
#include "cll_regs.h"
}

#ifndef CLL_MAX_LANES
#define CLL_MAX_LANES 4
#endif
#ifndef CLL_NUM_VC
#define CLL_NUM_VC 4
#endif

namespace {

std::unique_ptr<VerilatedContext> context;
std::unique_ptr<Vtb_cll_regs> top;
int passed = 0;
int failed = 0;
uint64_t cycles = 0;

void check(const std::string& name, bool condition) {
  if (condition) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s\n", name.c_str());
  }
}

void check_value(const std::string& name, uint32_t seen, uint32_t expected) {
  if (seen != expected) {
    std::printf("  %s: read 0x%08x, expected 0x%08x\n", name.c_str(), seen, expected);
  }
  check(name, seen == expected);
}

// Inputs change while the clock is low and are sampled at the rising edge
void tick() {
  top->clk_i = 0;
  top->eval();
  context->timeInc(1);
  top->clk_i = 1;
  top->eval();
  context->timeInc(1);
  top->clk_i = 0;
  top->eval();
  cycles++;
}

struct Transfer {
  uint32_t data;
  bool error;
  int wait_states;
};

Transfer apb(bool write, uint32_t address, uint32_t data = 0, uint8_t strobe = 0xF) {
  Transfer result{0, false, 0};
  top->psel_i = 1;
  top->penable_i = 0;
  top->pwrite_i = write;
  top->paddr_i = address;
  top->pwdata_i = write ? data : 0xDEADBEEF;
  top->pstrb_i = write ? strobe : 0;
  tick();
  top->penable_i = 1;
  for (int guard = 0; guard < 16; guard++) {
    top->eval();
    if (top->pready_o) {
      result.data = top->prdata_o;
      result.error = top->pslverr_o;
      tick();
      break;
    }
    result.wait_states++;
    tick();
  }
  top->psel_i = 0;
  top->penable_i = 0;
  top->pwrite_i = 0;
  return result;
}

uint32_t read(uint32_t address) { return apb(false, address).data; }

void write(uint32_t address, uint32_t data, uint8_t strobe = 0xF) {
  apb(true, address, data, strobe);
}

// One cycle of events, then the two cycles the counters need to show them
void raise(uint64_t events, uint32_t amount = 0, uint32_t channels = 0) {
  top->event_i = events;
  top->amount_i = amount;
  top->channels_i = channels;
  tick();
  top->event_i = 0;
  top->amount_i = 0;
  top->channels_i = 0;
  tick();
}

void reset() {
  top->rst_ni = 0;
  top->psel_i = 0;
  top->penable_i = 0;
  top->event_i = 0;

  // Status inputs start from random values, so the link is put in reset here
  top->amount_i = 0;
  top->channels_i = 0;
  top->state_i = CLL_STATE_RESET;
  top->width_log2_i = 0;
  top->lane_locked_i = 0;
  top->lanes_reversed_i = 0;
  top->tx_next_seq_i = 0;
  top->tx_acked_i = 0;
  top->rx_expected_i = 0;
  for (int i = 0; i < 4; i++) tick();
  top->rst_ni = 1;
  tick();
}

int popcount(uint32_t value) {
  int count = 0;
  for (; value; value &= value - 1) count++;
  return count;
}

// What one event of counter k adds, from the counter table of the register map
uint32_t expected_increment(int counter, uint32_t amount, uint32_t channels) {
  switch (counter) {
    case CLL_CNT_TX_SLOTS:
      return amount & 0xF;
    case CLL_CNT_TX_FRESH_DISCARDS:
    case CLL_CNT_RX_CORRECTED_SYMBOLS:
      return amount & 0xFF;
    case CLL_CNT_TX_CREDIT_STALLS:
    case CLL_CNT_RX_BUFFER_OVERFLOWS:
    case CLL_CNT_RX_TRUNCATED:
    case CLL_CNT_RX_MESSAGES:
      return popcount(channels);
    default:
      return 1;
  }
}

struct LogSource {
  int counter;
  uint32_t code;
};

// Logged events in the order the log writes them when raised together
const std::vector<LogSource> log_sources = {
    {CLL_CNT_TX_REPLAY_LIMIT, CLL_LOG_REPLAY_LIMIT},
    {CLL_CNT_TX_PROTOCOL_ERRORS, CLL_LOG_TX_PROTOCOL_ERROR},
    {CLL_CNT_TX_FRESH_DISCARDS, CLL_LOG_TX_FRESH_DISCARD},
    {CLL_CNT_TX_EMPTY_MESSAGES, CLL_LOG_EMPTY_MESSAGE},
    {CLL_CNT_TX_LONG_MESSAGES, CLL_LOG_LONG_MESSAGE},
    {CLL_CNT_TX_FRESH_DROPPED, CLL_LOG_FRESH_DROPPED},
    {CLL_CNT_RX_PROTOCOL_ERRORS, CLL_LOG_RX_PROTOCOL_ERROR},
    {CLL_CNT_RX_FRESH_DISCARDS, CLL_LOG_RX_FRESH_DISCARD},
    {CLL_CNT_RX_BUFFER_OVERFLOWS, CLL_LOG_BUFFER_OVERFLOW},
    {CLL_CNT_RX_TRUNCATED, CLL_LOG_TRUNCATED},
    {CLL_CNT_LT_TRAIN_FAILURES, CLL_LOG_TRAIN_FAIL},
    {CLL_CNT_LT_LINK_DOWN, CLL_LOG_LINK_DOWN},
    {CLL_CNT_LT_LOCK_LOSSES, CLL_LOG_LOCK_LOSS},
};

void test_reset_values() {
  check_value("ID reset value", read(CLL_REG_ID), CLL_ID_VALUE);
  uint32_t param = read(CLL_REG_PARAM);
  check_value("PARAM.MAX_LANES",
              (param & CLL_PARAM_MAX_LANES_MASK) >> CLL_PARAM_MAX_LANES_SHIFT, CLL_MAX_LANES);
  check_value("PARAM.NUM_VC", (param & CLL_PARAM_NUM_VC_MASK) >> CLL_PARAM_NUM_VC_SHIFT,
              CLL_NUM_VC);
  uint32_t depth = read(CLL_REG_DEPTH);
  check_value("DEPTH.REPLAY", (depth & CLL_DEPTH_REPLAY_MASK) >> CLL_DEPTH_REPLAY_SHIFT, 128);
  check_value("DEPTH.REORDER", (depth & CLL_DEPTH_REORDER_MASK) >> CLL_DEPTH_REORDER_SHIFT, 128);
  check_value("DEPTH.RX_VC_SLOTS",
              (depth & CLL_DEPTH_RX_VC_SLOTS_MASK) >> CLL_DEPTH_RX_VC_SLOTS_SHIFT, 512);
  check_value("CONTROL reset value", read(CLL_REG_CONTROL), CLL_CONTROL_LINK_ENABLE_MASK);
  check_value("REPLAY_TIMEOUT reset value", read(CLL_REG_REPLAY_TIMEOUT),
              CLL_REPLAY_TIMEOUT_RESET);
  check_value("REPLAY_LIMIT reset value", read(CLL_REG_REPLAY_LIMIT), CLL_REPLAY_LIMIT_RESET);
  check_value("RENAK_INTERVAL reset value", read(CLL_REG_RENAK_INTERVAL),
              CLL_RENAK_INTERVAL_RESET);
  check_value("TRAIN_TIMEOUT reset value", read(CLL_REG_TRAIN_TIMEOUT), CLL_TRAIN_TIMEOUT_RESET);
  check_value("RETRAIN_BAD_FLITS reset value", read(CLL_REG_RETRAIN_BAD_FLITS),
              CLL_RETRAIN_BAD_FLITS_RESET);
  check_value("STATUS reset value", read(CLL_REG_STATUS), 0);
  check_value("SEQ_STATUS reset value", read(CLL_REG_SEQ_STATUS), 0);
  check_value("IRQ_STATUS reset value", read(CLL_REG_IRQ_STATUS), 0);
  check_value("IRQ_ENABLE reset value", read(CLL_REG_IRQ_ENABLE), 0);
  check_value("LOG_STATUS reset value", read(CLL_REG_LOG_STATUS), 0);
  check_value("LOG_DATA of an empty log", read(CLL_REG_LOG_DATA), CLL_LOG_NONE);
  bool counters_zero = true;
  for (uint32_t i = 0; i < CLL_COUNTERS; i++) counters_zero &= read(CLL_REG_COUNTER(i)) == 0;
  check("every counter is zero after reset", counters_zero);
  check("irq low after reset", top->irq_o == 0);
  check("configuration outputs at their reset values",
        top->link_enable_o == 1 && top->retrain_req_o == 0 && top->lane_disable_o == 0 &&
            top->replay_timeout_o == 1024 && top->replay_limit_o == 8 &&
            top->renak_interval_o == 200 && top->train_timeout_o == 100000 &&
            top->retrain_bad_flits_o == 4);
  uint32_t time0 = read(CLL_REG_TIME);
  uint32_t time1 = read(CLL_REG_TIME);
  check_value("TIME advances one per cycle between two reads", time1 - time0, 2);
}

void test_errors() {
  const uint32_t unmapped[] = {0x028, 0x02C, 0x038, 0x050, 0x0FC, 0x190, 0x1FC, 0x200, 0xFFC};
  bool all = true;
  for (uint32_t address : unmapped) {
    Transfer t = apb(false, address);
    all &= t.error && t.data == 0;
    t = apb(true, address, 0xFFFFFFFF);
    all &= t.error;
  }
  check("PSLVERR on reads and writes of unmapped addresses", all);
  Transfer t = apb(false, CLL_REG_ID + 1);
  check("PSLVERR on an unaligned address", t.error);
  const uint32_t read_only[] = {CLL_REG_ID,     CLL_REG_PARAM,      CLL_REG_DEPTH,
                                CLL_REG_TIME,   CLL_REG_STATUS,     CLL_REG_SEQ_STATUS,
                                CLL_REG_LOG_DATA};
  all = true;
  for (uint32_t address : read_only) all &= apb(true, address, 0x12345678).error;
  check("PSLVERR on writes to read-only registers", all);
  check_value("ID unchanged by a refused write", read(CLL_REG_ID), CLL_ID_VALUE);
  t = apb(false, CLL_REG_CONTROL);
  check("no PSLVERR and no wait state on a mapped read", !t.error && t.wait_states == 0);
  t = apb(true, CLL_REG_REPLAY_LIMIT, 8);
  check("no PSLVERR and no wait state on a mapped write", !t.error && t.wait_states == 0);
}

void test_configuration() {
  write(CLL_REG_REPLAY_TIMEOUT, 0xBEEF);
  write(CLL_REG_REPLAY_LIMIT, 0x33);
  write(CLL_REG_RENAK_INTERVAL, 0x1234);
  write(CLL_REG_TRAIN_TIMEOUT, 0xFFFFFFFF);
  write(CLL_REG_RETRAIN_BAD_FLITS, 0xA);
  check_value("REPLAY_TIMEOUT write and read", read(CLL_REG_REPLAY_TIMEOUT), 0xBEEF);
  check_value("REPLAY_LIMIT write and read", read(CLL_REG_REPLAY_LIMIT), 0x33);
  check_value("RENAK_INTERVAL write and read", read(CLL_REG_RENAK_INTERVAL), 0x1234);
  check_value("TRAIN_TIMEOUT keeps 20 bits", read(CLL_REG_TRAIN_TIMEOUT), 0xFFFFF);
  check_value("RETRAIN_BAD_FLITS write and read", read(CLL_REG_RETRAIN_BAD_FLITS), 0xA);
  check("configuration outputs follow the registers",
        top->replay_timeout_o == 0xBEEF && top->replay_limit_o == 0x33 &&
            top->renak_interval_o == 0x1234 && top->train_timeout_o == 0xFFFFF &&
            top->retrain_bad_flits_o == 0xA);

  // Byte strobes
  write(CLL_REG_REPLAY_TIMEOUT, 0x0000AA55, 0x1);
  check_value("PSTRB 0001 writes byte 0 only", read(CLL_REG_REPLAY_TIMEOUT), 0xBE55);
  write(CLL_REG_REPLAY_TIMEOUT, 0x00001100, 0x2);
  check_value("PSTRB 0010 writes byte 1 only", read(CLL_REG_REPLAY_TIMEOUT), 0x1155);
  write(CLL_REG_TRAIN_TIMEOUT, 0x00010000, 0x4);
  check_value("PSTRB 0100 writes byte 2 only", read(CLL_REG_TRAIN_TIMEOUT), 0x1FFFF);
  write(CLL_REG_REPLAY_LIMIT, 0x77, 0x0);
  check_value("PSTRB 0000 writes nothing", read(CLL_REG_REPLAY_LIMIT), 0x33);

  // Control
  uint32_t lanes = (1u << CLL_MAX_LANES) - 1;
  write(CLL_REG_CONTROL, 0xFFFF0000 | (0xFFu << CLL_CONTROL_LANE_DISABLE_SHIFT));
  check_value("CONTROL keeps lane_disable to MAX_LANES bits", read(CLL_REG_CONTROL),
              lanes << CLL_CONTROL_LANE_DISABLE_SHIFT);
  check("link_enable and lane_disable outputs", top->link_enable_o == 0 &&
                                                    top->lane_disable_o == lanes);
  write(CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK);
  check("link_enable output set again", top->link_enable_o == 1 && top->lane_disable_o == 0);

  // Retrain request, one cycle
  top->psel_i = 1;
  top->pwrite_i = 1;
  top->paddr_i = CLL_REG_CONTROL;
  top->pwdata_i = CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_RETRAIN_MASK;
  top->pstrb_i = 0xF;
  tick();
  top->penable_i = 1;
  tick();
  top->psel_i = 0;
  top->penable_i = 0;
  int high = 0;
  for (int i = 0; i < 6; i++) {
    top->eval();
    high += top->retrain_req_o;
    tick();
  }
  check("RETRAIN write pulses retrain_req for exactly one cycle", high == 1);
  check_value("RETRAIN reads back as zero", read(CLL_REG_CONTROL), CLL_CONTROL_LINK_ENABLE_MASK);

  // Status
  top->state_i = CLL_STATE_CONFIGURE;
  top->width_log2_i = 1;
  top->lane_locked_i = 0x5 & lanes;
  top->lanes_reversed_i = 1;
  top->tx_next_seq_i = 0x2A5;
  top->tx_acked_i = 0x1C3;
  top->rx_expected_i = 0x3FF;
  tick();
  tick();
  uint32_t status = read(CLL_REG_STATUS);
  check_value("STATUS.STATE", (status & CLL_STATUS_STATE_MASK) >> CLL_STATUS_STATE_SHIFT,
              CLL_STATE_CONFIGURE);
  check_value("STATUS.WIDTH_LOG2",
              (status & CLL_STATUS_WIDTH_LOG2_MASK) >> CLL_STATUS_WIDTH_LOG2_SHIFT, 1);
  check_value("STATUS.LANES_REVERSED",
              (status & CLL_STATUS_LANES_REVERSED_MASK) >> CLL_STATUS_LANES_REVERSED_SHIFT, 1);
  check_value("STATUS.LANE_LOCKED",
              (status & CLL_STATUS_LANE_LOCKED_MASK) >> CLL_STATUS_LANE_LOCKED_SHIFT, 0x5 & lanes);
  uint32_t seq = read(CLL_REG_SEQ_STATUS);
  check_value("SEQ_STATUS.TX_NEXT", (seq & CLL_SEQ_TX_NEXT_MASK) >> CLL_SEQ_TX_NEXT_SHIFT, 0x2A5);
  check_value("SEQ_STATUS.TX_ACKED", (seq & CLL_SEQ_TX_ACKED_MASK) >> CLL_SEQ_TX_ACKED_SHIFT,
              0x1C3);
  check_value("SEQ_STATUS.RX_EXPECTED",
              (seq & CLL_SEQ_RX_EXPECTED_MASK) >> CLL_SEQ_RX_EXPECTED_SHIFT, 0x3FF);
}

void test_counters() {
  write(CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_CLEAR_COUNTERS_MASK);
  uint32_t channels = 0x5 & ((1u << CLL_NUM_VC) - 1);
  if (CLL_NUM_VC > 2) channels |= 1u << (CLL_NUM_VC - 1);

  // Each event alone, twice, then all of them in one cycle
  bool alone = true;
  bool isolated = true;
  for (int k = 0; k < (int)CLL_COUNTERS; k++) {
    uint32_t amount = 9 + 17 * k;
    raise(1ull << k, amount, channels);
    raise(1ull << k, amount, channels);
    uint32_t expected = 2 * expected_increment(k, amount, channels);
    uint32_t seen = read(CLL_REG_COUNTER(k));
    if (seen != expected) {
      std::printf("  counter %d: read %u, expected %u\n", k, seen, expected);
      alone = false;
    }
    for (int other = 0; other < (int)CLL_COUNTERS; other++) {
      if (other != k && read(CLL_REG_COUNTER(other)) != 0) isolated = false;
    }
    write(CLL_REG_COUNTER(k), 0);
    if (read(CLL_REG_COUNTER(k)) != 0) alone = false;
  }
  check("each event increments its own counter by its documented amount", alone);
  check("an event touches no other counter", isolated);
  check("writing 0 clears a counter", read(CLL_REG_COUNTER(CLL_CNT_LT_PARTNER_FRESH)) == 0);

  raise((1ull << CLL_COUNTERS) - 1, 200, channels);
  bool together = true;
  for (int k = 0; k < (int)CLL_COUNTERS; k++) {
    together &= read(CLL_REG_COUNTER(k)) == expected_increment(k, 200, channels);
  }
  check("all events in one cycle reach their counters", together);

  write(CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_CLEAR_COUNTERS_MASK);
  bool cleared = true;
  for (int k = 0; k < (int)CLL_COUNTERS; k++) cleared &= read(CLL_REG_COUNTER(k)) == 0;
  check("CLEAR_COUNTERS clears every counter", cleared);
  check_value("CLEAR_COUNTERS reads back as zero", read(CLL_REG_CONTROL),
              CLL_CONTROL_LINK_ENABLE_MASK);

  // Saturation
  write(CLL_REG_COUNTER(CLL_CNT_RX_CORRECTED_SYMBOLS), 0xFFFFFF80);
  raise(1ull << CLL_CNT_RX_CORRECTED_SYMBOLS, 0x7F);
  check_value("counter reaches 0xFFFFFFFF exactly",
              read(CLL_REG_COUNTER(CLL_CNT_RX_CORRECTED_SYMBOLS)), 0xFFFFFFFF);
  raise(1ull << CLL_CNT_RX_CORRECTED_SYMBOLS, 0xFF);
  check_value("counter saturates instead of wrapping",
              read(CLL_REG_COUNTER(CLL_CNT_RX_CORRECTED_SYMBOLS)), 0xFFFFFFFF);
  write(CLL_REG_COUNTER(CLL_CNT_RX_FLITS), 0xFFFFFFFE);
  raise(1ull << CLL_CNT_RX_FLITS);
  raise(1ull << CLL_CNT_RX_FLITS);
  raise(1ull << CLL_CNT_RX_FLITS);
  check_value("pulse counter saturates", read(CLL_REG_COUNTER(CLL_CNT_RX_FLITS)), 0xFFFFFFFF);

  // Byte strobes on a counter
  write(CLL_REG_COUNTER(CLL_CNT_RX_FLITS), 0x00000012, 0x1);
  check_value("PSTRB on a counter writes only the strobed byte",
              read(CLL_REG_COUNTER(CLL_CNT_RX_FLITS)), 0xFFFFFF12);

  // Visibility: an event in cycle t reaches a read whose setup phase is in t + 2
  write(CLL_REG_COUNTER(CLL_CNT_RX_GOOD_FLITS), 0);
  top->event_i = 1ull << CLL_CNT_RX_GOOD_FLITS;
  tick();
  top->event_i = 0;
  tick();
  check_value("event visible to a read two cycles later",
              read(CLL_REG_COUNTER(CLL_CNT_RX_GOOD_FLITS)), 1);

  // A write in the cycle the counter increments wins
  write(CLL_REG_COUNTER(CLL_CNT_RX_GOOD_FLITS), 50);
  top->psel_i = 1;
  top->pwrite_i = 1;
  top->paddr_i = CLL_REG_COUNTER(CLL_CNT_RX_GOOD_FLITS);
  top->pwdata_i = 1000;
  top->pstrb_i = 0xF;
  top->event_i = 1ull << CLL_CNT_RX_GOOD_FLITS;
  tick();
  top->event_i = 0;
  top->penable_i = 1;
  tick();
  top->psel_i = 0;
  top->penable_i = 0;
  tick();
  check_value("write wins over an increment in the same cycle",
              read(CLL_REG_COUNTER(CLL_CNT_RX_GOOD_FLITS)), 1000);
  write(CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_CLEAR_COUNTERS_MASK);
}

// Empty the log and clear every interrupt status bit
void quiesce() {
  for (int i = 0; i < 16; i++) tick();
  for (int i = 0; i < 16 && (read(CLL_REG_LOG_STATUS) & CLL_LOG_STATUS_COUNT_MASK) != 0; i++) {
    read(CLL_REG_LOG_DATA);
  }
  write(CLL_REG_LOG_STATUS, CLL_LOG_STATUS_OVERFLOW_MASK);
  write(CLL_REG_IRQ_STATUS, CLL_IRQ_ALL);
}

void test_interrupt() {
  quiesce();
  write(CLL_REG_IRQ_ENABLE, CLL_IRQ_ALL);
  check_value("IRQ_ENABLE write and read", read(CLL_REG_IRQ_ENABLE), CLL_IRQ_ALL);
  check("irq low with nothing pending", top->irq_o == 0);

  struct IrqCase {
    int counter;
    uint32_t bit;
    const char* name;
  };
  const IrqCase cases[] = {
      {CLL_CNT_LT_LINK_DOWN, CLL_IRQ_LINK_DOWN, "LINK_DOWN"},
      {CLL_CNT_LT_RETRAINS, CLL_IRQ_RETRAIN, "RETRAIN"},
      {CLL_CNT_LT_DEGRADES, CLL_IRQ_DEGRADE, "DEGRADE"},
      {CLL_CNT_LT_PARTNER_FRESH, CLL_IRQ_PARTNER_FRESH, "PARTNER_FRESH"},
  };
  for (const IrqCase& c : cases) {
    raise(1ull << c.counter);
    uint32_t status = read(CLL_REG_IRQ_STATUS);
    check(std::string("IRQ_STATUS.") + c.name + " set by its event", (status & c.bit) != 0);
    check(std::string("irq high on ") + c.name, top->irq_o == 1);
    write(CLL_REG_IRQ_STATUS, c.bit);
    check(std::string("IRQ_STATUS.") + c.name + " cleared by writing 1",
          (read(CLL_REG_IRQ_STATUS) & c.bit) == 0);
  }
  quiesce();
  check("irq low after every bit is cleared", top->irq_o == 0);

  // Link up on entry to active
  top->state_i = CLL_STATE_ACTIVE;
  tick();
  tick();
  tick();
  check("IRQ_STATUS.LINK_UP set on entry to active",
        (read(CLL_REG_IRQ_STATUS) & CLL_IRQ_LINK_UP) != 0);
  write(CLL_REG_IRQ_STATUS, CLL_IRQ_LINK_UP);
  tick();
  check("LINK_UP stays clear while the state stays active",
        (read(CLL_REG_IRQ_STATUS) & CLL_IRQ_LINK_UP) == 0);

  // Enable masks the output but not the status
  write(CLL_REG_IRQ_ENABLE, CLL_IRQ_ALL & ~CLL_IRQ_RETRAIN);
  raise(1ull << CLL_CNT_LT_RETRAINS);
  check("a disabled bit sets status but not irq",
        (read(CLL_REG_IRQ_STATUS) & CLL_IRQ_RETRAIN) != 0 && top->irq_o == 0);
  write(CLL_REG_IRQ_STATUS, CLL_IRQ_RETRAIN);

  // Event and clear in one cycle: the bit stays set
  write(CLL_REG_IRQ_ENABLE, CLL_IRQ_ALL);
  top->psel_i = 1;
  top->pwrite_i = 1;
  top->paddr_i = CLL_REG_IRQ_STATUS;
  top->pwdata_i = CLL_IRQ_DEGRADE;
  top->pstrb_i = 0xF;
  top->event_i = 1ull << CLL_CNT_LT_DEGRADES;
  tick();
  top->event_i = 0;
  top->penable_i = 1;
  tick();
  top->psel_i = 0;
  top->penable_i = 0;
  tick();
  check("an event wins over a clear of its bit in the same cycle",
        (read(CLL_REG_IRQ_STATUS) & CLL_IRQ_DEGRADE) != 0 && top->irq_o == 1);
  write(CLL_REG_IRQ_STATUS, CLL_IRQ_ALL, 0x0);
  check("a clear with PSTRB 0000 clears nothing",
        (read(CLL_REG_IRQ_STATUS) & CLL_IRQ_DEGRADE) != 0);
  write(CLL_REG_IRQ_STATUS, CLL_IRQ_ALL);
  check("irq low again", top->irq_o == 0);
  write(CLL_REG_IRQ_ENABLE, 0);
}

void test_log() {
  quiesce();
  check_value("log empty before the log test", read(CLL_REG_LOG_STATUS), 0);

  // Three events in one cycle come out in code order, with channel and time
  uint32_t vc = CLL_NUM_VC - 1;
  uint32_t before = read(CLL_REG_TIME);
  raise((1ull << CLL_CNT_LT_LOCK_LOSSES) | (1ull << CLL_CNT_RX_BUFFER_OVERFLOWS) |
            (1ull << CLL_CNT_TX_REPLAY_LIMIT),
        0, 1u << vc);
  for (int i = 0; i < 3; i++) tick();
  check_value("three simultaneous events give three entries",
              read(CLL_REG_LOG_STATUS) & CLL_LOG_STATUS_COUNT_MASK, 3);
  check("IRQ_STATUS.ERROR set by a logged event",
        (read(CLL_REG_IRQ_STATUS) & CLL_IRQ_ERROR) != 0);
  uint32_t first = read(CLL_REG_LOG_DATA);
  uint32_t second = read(CLL_REG_LOG_DATA);
  uint32_t third = read(CLL_REG_LOG_DATA);
  check_value("first entry code", first & CLL_LOG_CODE_MASK, CLL_LOG_REPLAY_LIMIT);
  check_value("second entry code", second & CLL_LOG_CODE_MASK, CLL_LOG_BUFFER_OVERFLOW);
  check_value("second entry channel", (second & CLL_LOG_CHANNEL_MASK) >> CLL_LOG_CHANNEL_SHIFT,
              vc);
  check_value("third entry code", third & CLL_LOG_CODE_MASK, CLL_LOG_LOCK_LOSS);
  uint32_t stamp = (first & CLL_LOG_TIME_MASK) >> CLL_LOG_TIME_SHIFT;
  uint32_t stamp3 = (third & CLL_LOG_TIME_MASK) >> CLL_LOG_TIME_SHIFT;
  uint32_t low = (before + 1) & 0xFFFFFF;
  check("timestamps follow TIME and the write order",
        stamp - low < 8 && stamp3 - stamp == 2);
  check_value("log empty after three pops", read(CLL_REG_LOG_STATUS), 0);
  check_value("reading an empty log returns zero", read(CLL_REG_LOG_DATA), 0);

  // Each logged source on its own
  bool codes = true;
  for (const LogSource& source : log_sources) {
    raise(1ull << source.counter, 1, 1);
    tick();
    uint32_t entry = read(CLL_REG_LOG_DATA);
    if ((entry & CLL_LOG_CODE_MASK) != source.code) {
      std::printf("  counter %d logged code %u, expected %u\n", source.counter,
                  entry & CLL_LOG_CODE_MASK, source.code);
      codes = false;
    }
  }
  check("every serious event writes its documented code", codes);
  bool quiet = true;
  for (int k = 0; k < (int)CLL_COUNTERS; k++) {
    bool logged = false;
    for (const LogSource& source : log_sources) logged |= source.counter == k;
    if (logged) continue;
    raise(1ull << k, 1, 1);
    tick();
    quiet &= read(CLL_REG_LOG_STATUS) == 0;
  }
  check("other events write no log entry", quiet);

  // Overflow: ten different events for eight entries
  write(CLL_REG_IRQ_STATUS, CLL_IRQ_ALL);
  uint64_t ten = 0;
  for (int i = 0; i < 10; i++) ten |= 1ull << log_sources[i].counter;
  raise(ten, 1, 1);
  for (int i = 0; i < 12; i++) tick();
  uint32_t log_status = read(CLL_REG_LOG_STATUS);
  check_value("log holds eight entries", log_status & CLL_LOG_STATUS_COUNT_MASK, 8);
  check("overflow flag set when an entry is dropped",
        (log_status & CLL_LOG_STATUS_OVERFLOW_MASK) != 0);
  check("IRQ_STATUS.LOG_OVERFLOW set", (read(CLL_REG_IRQ_STATUS) & CLL_IRQ_LOG_OVERFLOW) != 0);
  bool order = true;
  for (int i = 0; i < 8; i++) {
    order &= (read(CLL_REG_LOG_DATA) & CLL_LOG_CODE_MASK) == log_sources[i].code;
  }
  check("the oldest eight entries are kept, newer ones dropped", order);
  write(CLL_REG_LOG_STATUS, 0, 0xF);
  check("overflow flag stays on a write of 0",
        (read(CLL_REG_LOG_STATUS) & CLL_LOG_STATUS_OVERFLOW_MASK) != 0);
  write(CLL_REG_LOG_STATUS, CLL_LOG_STATUS_OVERFLOW_MASK, 0x1);
  check("overflow flag stays on a write without byte 1",
        (read(CLL_REG_LOG_STATUS) & CLL_LOG_STATUS_OVERFLOW_MASK) != 0);
  write(CLL_REG_LOG_STATUS, CLL_LOG_STATUS_OVERFLOW_MASK);
  check_value("overflow flag cleared by writing 1", read(CLL_REG_LOG_STATUS), 0);

}

void test_log_pop_and_push() {
  // Fill the log with eight entries, then time one more event so that it is
  // written in the access cycle of a LOG_DATA read
  for (int i = 0; i < 8; i++) raise(1ull << log_sources[i].counter, 1, 1);
  tick();
  check_value("log full before the pop and push",
              read(CLL_REG_LOG_STATUS) & CLL_LOG_STATUS_COUNT_MASK, 8);
  top->event_i = 1ull << CLL_CNT_LT_LOCK_LOSSES;
  tick();
  top->event_i = 0;
  top->psel_i = 1;
  top->pwrite_i = 0;
  top->paddr_i = CLL_REG_LOG_DATA;
  top->pstrb_i = 0;
  tick();
  top->penable_i = 1;
  top->eval();
  uint32_t popped = top->prdata_o;
  tick();
  top->psel_i = 0;
  top->penable_i = 0;
  for (int i = 0; i < 4; i++) tick();
  uint32_t status = read(CLL_REG_LOG_STATUS);
  check_value("read returns the oldest entry", popped & CLL_LOG_CODE_MASK, log_sources[0].code);
  check_value("pop and push in one cycle keep the log full",
              status & CLL_LOG_STATUS_COUNT_MASK, 8);
  check("no overflow when a pop makes room in the same cycle",
        (status & CLL_LOG_STATUS_OVERFLOW_MASK) == 0);
  uint32_t last = 0;
  for (int i = 0; i < 8; i++) last = read(CLL_REG_LOG_DATA);
  check_value("the new entry is the last one", last & CLL_LOG_CODE_MASK, CLL_LOG_LOCK_LOSS);
}

void test_reset_access() {
  // Setup phase in the last reset cycle, access after it: one wait state
  write(CLL_REG_REPLAY_LIMIT, 0x44);
  top->rst_ni = 0;
  tick();
  tick();
  check("PREADY low in reset", top->pready_o == 0);
  top->psel_i = 1;
  top->penable_i = 0;
  top->pwrite_i = 0;
  top->paddr_i = CLL_REG_REPLAY_LIMIT;
  top->pstrb_i = 0;
  tick();
  top->rst_ni = 1;
  top->penable_i = 1;
  int waits = 0;
  uint32_t data = 0;
  for (int guard = 0; guard < 8; guard++) {
    top->eval();
    if (top->pready_o) {
      data = top->prdata_o;
      tick();
      break;
    }
    waits++;
    tick();
  }
  top->psel_i = 0;
  top->penable_i = 0;
  check_value("transfer started in reset returns the reset value", data, CLL_REPLAY_LIMIT_RESET);
  check("transfer started in reset completes after one wait state", waits == 1);

  // A transfer in the first cycle after reset
  top->rst_ni = 0;
  tick();
  tick();
  top->rst_ni = 1;
  Transfer t = apb(false, CLL_REG_ID);
  check("read in the first cycle after reset", t.data == CLL_ID_VALUE && t.wait_states == 0);
}

}  // namespace

int main(int argc, char** argv) {
  context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  top = std::make_unique<Vtb_cll_regs>(context.get());
  reset();

  test_reset_values();
  test_errors();
  test_configuration();
  test_counters();
  test_interrupt();
  test_log();
  test_log_pop_and_push();
  test_reset_access();

  top->final();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
