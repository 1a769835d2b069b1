// Register accesses that meet link events in one core cycle, at the top level

#include <algorithm>
#include <climits>
#include <cstdlib>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "case_tests.h"
#include "cll_regs.h"
#include "tests_regs.h"

namespace tb {
namespace {

using cases::hex;

// Every access and event of these tests is on A
constexpr int kA = 0;

// RENAK_INTERVAL reset value of the register map, kept apart from the C header so
// that a header that follows the RTL cannot hide a wrong value
constexpr uint32_t kRenakIntervalReset = 200;

// Cycles between two empty messages that must not meet in the log
constexpr int kSpacing = 40;

// APB transfers and empty messages on A, placed on A's core edges. An action at
// step n is taken after edge n of the run, so a transfer placed there has its
// setup phase in the cycle after edge n + 1, and an empty message is offered in
// that cycle and taken at edge n + 2 if TREADY is high.
class Timeline {
 public:
  explicit Timeline(LinkPair& pair_in) : pair(pair_in) {}

  LinkPair& pair;
  std::map<const ApbOp*, uint64_t> done;  // edge that completed each transfer
  std::vector<uint64_t> accepted[kChannels];  // edges that took an empty message
  std::vector<uint64_t> ended[kChannels];     // edges that took the TLAST word of a message
  std::map<uint64_t, bool> irq;               // irq_o in the cycle after each edge

  ApbOp* read(int step, uint16_t address) {
    ops_.emplace_back();
    ops_.back().address = address;
    actions_.push_back({step, &ops_.back(), -1});
    return &ops_.back();
  }

  ApbOp* write(int step, uint16_t address, uint32_t value, uint8_t strobe = 0xF) {
    ops_.emplace_back();
    ApbOp& op = ops_.back();
    op.address = address;
    op.write = true;
    op.wdata = value;
    op.strobe = strobe;
    actions_.push_back({step, &op, -1});
    return &op;
  }

  void empty(int step, int channel) { actions_.push_back({step, nullptr, channel}); }

  // One message of the given slots, offered from the cycle after step + 1
  void message(int step, int channel, int slots) { actions_.push_back({step, nullptr, channel, slots}); }

  // Returns false when a transfer did not complete
  bool run(int steps) {
    size_t seen[kChannels];
    uint64_t messages[kChannels];
    for (int vc = 0; vc < kChannels; vc++) {
      seen[vc] = pair.source[kA][vc].empty_times.size();
      messages[vc] = pair.source[kA][vc].accepted_messages;
    }
    for (int step = 0; step <= steps; step++) {
      for (const Action& action : actions_) {
        if (action.step != step) continue;
        if (action.op) {
          pair.apb[kA].submit(action.op);
        } else if (action.slots) {
          SourceConfig& config = pair.source[kA][action.channel].config;
          config.enabled = true;
          config.min_slots = action.slots;
          config.max_slots = action.slots;
          config.max_messages = pair.source[kA][action.channel].accepted_messages + 1;
        } else {
          pair.source[kA][action.channel].config.empty_messages++;
        }
      }
      pair.step_to_core_edge(kA);
      uint64_t edge = pair.core_cycles(kA);
      irq[edge] = pair.irq(kA);
      for (ApbOp& op : ops_)
        if (op.done && !done.count(&op)) done[&op] = edge;
      for (int vc = 0; vc < kChannels; vc++) {
        for (; seen[vc] < pair.source[kA][vc].empty_times.size(); seen[vc]++) accepted[vc].push_back(edge);
        for (; messages[vc] < pair.source[kA][vc].accepted_messages; messages[vc]++) ended[vc].push_back(edge);
      }
    }
    bool complete = done.size() == ops_.size();
    if (!complete) pair.apb[kA].drop();
    return complete;
  }

  // Cycle of the setup phase, named by the edge that starts it
  uint64_t setup(const ApbOp* op) const { return done.at(op) - 2 - op->wait_cycles; }

 private:
  struct Action {
    int step;
    ApbOp* op;
    int channel;
    int slots = 0;
  };
  std::deque<ApbOp> ops_;
  std::vector<Action> actions_;
};

class MeetBench {
 public:
  MeetBench(LinkPair& pair_in, Checks& checks_in) : pair(pair_in), checks(checks_in) {}

  LinkPair& pair;
  Checks& checks;

  // Cycles from the edge that takes an empty message to the cycle in which the
  // packer reports it. The ports do not show the report, so we take it from
  // TX_EMPTY_MESSAGES, which shows an event two cycles after its report.
  int report = INT32_MIN;

  uint32_t read(uint16_t address) {
    uint32_t value = 0;
    if (!cases::read_reg(pair, kA, address, &value))
      checks.check(false, "APB A", "read of " + hex(address) + " did not complete without PSLVERR");
    return value;
  }

  void write(uint16_t address, uint32_t value, uint8_t strobe = 0xF) {
    if (!cases::write_reg(pair, kA, address, value, strobe))
      checks.check(false, "APB A", "write of " + hex(address) + " did not complete without PSLVERR");
  }

  unsigned log_count() { return read(CLL_REG_LOG_STATUS) & CLL_LOG_STATUS_COUNT_MASK; }

  void drain_log() {
    for (unsigned count = log_count(); count > 0; count--) read(CLL_REG_LOG_DATA);
  }

  // One empty message at a time, each written to the log on its own
  void empty_messages(int count, int channel = 0) {
    Source& source = pair.source[kA][channel];
    for (int i = 0; i < count; i++) {
      size_t before = source.empty_times.size();
      source.config.empty_messages = 1;
      bool taken = pair.run_until([&] { return source.empty_times.size() > before; }, 2000);
      checks.check(taken, "empty message taken", "A channel " + std::to_string(channel));
      pair.run_cycles(kSpacing);
    }
  }

  void fill_log() {
    unsigned count = log_count();
    if (count < CLL_LOG_DEPTH) empty_messages(int(CLL_LOG_DEPTH - count));
    unsigned full = log_count();
    checks.check(full == CLL_LOG_DEPTH, "log full", "LOG_STATUS.COUNT " + std::to_string(full));
  }

  // First cycle, counted from the edge that took an empty message, whose read of
  // address satisfies seen(). Reads run back to back from 3 cycles before the
  // message, so two passes one cycle apart cover every cycle.
  int first_seen(const std::string& name, uint16_t address, const std::function<void()>& prepare,
                 const std::function<bool(uint32_t)>& seen, bool irq_follows = false) {
    int first[2] = {INT32_MIN, INT32_MIN};
    int rise[2] = {INT32_MIN, INT32_MIN};
    bool ordered = true;
    for (int pass = 0; pass < 2; pass++) {
      prepare();
      Timeline line(pair);
      std::vector<ApbOp*> reads;
      for (int i = 0; i < 12; i++) reads.push_back(line.read(0, address));
      line.empty(2 + pass, 0);
      bool complete = line.run(40);
      if (!complete || line.accepted[0].size() != 1) {
        checks.check(false, "first read of " + name, "transfers complete " + std::to_string(complete) +
                                                       ", empty messages taken " +
                                                       std::to_string(line.accepted[0].size()));
        return INT32_MIN;
      }
      uint64_t taken = line.accepted[0][0];
      for (const auto& [edge, level] : line.irq)
        if (level && rise[pass] == INT32_MIN) rise[pass] = int(int64_t(edge) - int64_t(taken));
      for (ApbOp* op : reads) {
        int offset = int(int64_t(line.setup(op)) - int64_t(taken));
        bool hit = seen(op->rdata);
        if (hit && first[pass] == INT32_MIN) first[pass] = offset;
        if (!hit && first[pass] != INT32_MIN) ordered = false;
      }
      pair.run_cycles(kSpacing);
    }
    int low = std::min(first[0], first[1]), high = std::max(first[0], first[1]);
    bool ok = first[0] != INT32_MIN && first[1] != INT32_MIN && high - low == 1 && ordered && low > -3;
    checks.check(ok, "first read of " + name,
                 "first read that sees it, cycles after the empty message was taken: " + std::to_string(first[0]) +
                     " and " + std::to_string(first[1]) + " in two passes one cycle apart" +
                     (ordered ? "" : ", and a later read lost it again"));

    // irq_o rises in the first cycle in which the enabled bit is set
    if (irq_follows)
      checks.check(ok && rise[0] == low && rise[1] == low, "irq_o with " + name,
                   "irq_o first high " + std::to_string(rise[0]) + " and " + std::to_string(rise[1]) +
                       " cycles after the empty message was taken, the bit from " + std::to_string(low));
    return ok ? low : INT32_MIN;
  }

  // The report cycle, once per test
  bool calibrate() {
    if (report != INT32_MIN) return true;
    uint32_t counter = 0;
    int seen = first_seen(
        "TX_EMPTY_MESSAGES", CLL_REG_COUNTER(CLL_CNT_TX_EMPTY_MESSAGES),
        [&] { counter = read(CLL_REG_COUNTER(CLL_CNT_TX_EMPTY_MESSAGES)); },
        [&](uint32_t value) { return value != counter; });
    if (seen == INT32_MIN) return false;
    report = seen - 2;
    checks.note("TX_EMPTY_MESSAGES seen " + std::to_string(seen) +
                " cycles after the edge that takes an empty message, so the packer reports it " +
                std::to_string(report) + " cycles after that edge");
    return true;
  }

  // A flag first seen in the stated cycle, counted from the report
  void expect_lag(const std::string& name, int seen, int lag, const std::string& rule) {
    if (seen == INT32_MIN || report == INT32_MIN) return;
    checks.check(seen - report == lag, name + " lag",
                 "first seen by a read set up in cycle " + std::to_string(seen - report) +
                     " of the report, expected cycle " + std::to_string(lag) + " (" + rule + ")");
  }

  // W1C of a flag meeting the event that sets it. delay is the cycle, counted
  // from the edge that took the empty message, from which a read first sees the
  // flag, so the flag is set on that edge and a write whose access phase ends on
  // that edge meets it.
  void clear_sweep(const std::string& name, uint16_t address, uint32_t bit, int delay,
                   const std::function<void()>& prepare, bool check_irq) {
    std::string outcome;
    for (int offset = -3; offset <= 3; offset++) {
      prepare();
      uint32_t before = read(address);
      checks.check((before & bit) != 0, name + " set before the clear", hex(before));

      // Write effect on edge step + 3, message taken on edge 12
      Timeline line(pair);
      line.empty(10, 0);
      int step = 12 + delay + offset - 3;
      ApbOp* clear = line.write(step, address, bit);
      bool complete = line.run(std::max(step, 10) + 30);
      if (!complete || line.accepted[0].size() != 1) {
        checks.check(false, name + " meet", "transfers complete " + std::to_string(complete) +
                                                ", empty messages taken " + std::to_string(line.accepted[0].size()));
        continue;
      }
      int actual = int(int64_t(line.done.at(clear)) - int64_t(line.accepted[0][0] + uint64_t(delay)));
      uint32_t after = read(address);
      pair.run_cycles(2);
      bool set = (after & bit) != 0;
      outcome += " " + std::to_string(actual) + ":" + (set ? "set" : "clear");
      bool expected = actual <= 0;
      std::string when = actual < 0   ? "clear before the event, so the event sets it again"
                         : actual == 0 ? "clear in the cycle of the event, and the bit stays set"
                                       : "clear after the event";
      checks.check(set == expected, name + " meet",
                   "write ends " + std::to_string(actual) + " cycles from the edge that sets it (" + when +
                       "): read " + hex(after));
      // irq_o follows the bit in every cycle. The bit is clear from the
      // write's last edge until the edge that sets it, and set otherwise.
      if (check_irq) {
        uint64_t cleared = line.done.at(clear), raised = line.accepted[0][0] + uint64_t(delay);
        std::string wrong;
        for (const auto& [edge, level] : line.irq) {
          bool bit = actual <= 0 ? !(edge >= cleared && edge < raised) : edge < cleared;
          if (level != bit) wrong += " " + std::to_string(int64_t(edge) - int64_t(raised)) + ":" + std::to_string(level);
        }
        bool level = pair.irq(kA);
        checks.check(level == set && wrong.empty(), "irq_o across the clear",
                     "irq_o " + std::to_string(level) + " at the end with " + name + (set ? " set" : " clear") +
                         " and enabled" +
                         (wrong.empty() ? ", and in every cycle of the run as the bit"
                                        : "; cycles from the setting edge where irq_o differs from the bit:" + wrong));
      }
      pair.run_cycles(kSpacing);
    }
    checks.note(name + " after a W1C, by cycle of the write's end against the setting edge:" + outcome);
  }
};

// Phase: interrupt status and log flags against their clears

void phase_flags(MeetBench& bench) {
  LinkPair& pair = bench.pair;
  Checks& checks = bench.checks;
  checks.note("phase flags and clears in one cycle");
  bench.write(CLL_REG_IRQ_STATUS, CLL_IRQ_ALL);
  bench.write(CLL_REG_LOG_STATUS, CLL_LOG_STATUS_OVERFLOW_MASK);
  bench.write(CLL_REG_IRQ_ENABLE, CLL_IRQ_ERROR | CLL_IRQ_LOG_OVERFLOW);
  bench.drain_log();
  uint32_t empties_before = bench.read(CLL_REG_COUNTER(CLL_CNT_TX_EMPTY_MESSAGES));
  uint64_t taken_before = pair.source[kA][0].empty_times.size();

  // Where each effect of an empty message first shows. ERROR and irq_o come two
  // cycles after the report, like the counter, and the entry is written in
  // cycle 2 and found by a read set up in cycle 3.
  if (!bench.calibrate()) return;
  int error_delay = bench.first_seen(
      "IRQ_STATUS.ERROR", CLL_REG_IRQ_STATUS, [&] { bench.write(CLL_REG_IRQ_STATUS, CLL_IRQ_ERROR); },
      [](uint32_t value) { return (value & CLL_IRQ_ERROR) != 0; }, true);
  bench.expect_lag("IRQ_STATUS.ERROR", error_delay, 2, "register map, section Interrupt");
  int entry_delay = bench.first_seen(
      "LOG_STATUS.COUNT", CLL_REG_LOG_STATUS, [&] { bench.drain_log(); },
      [](uint32_t value) { return (value & CLL_LOG_STATUS_COUNT_MASK) != 0; });
  bench.expect_lag("LOG_STATUS.COUNT", entry_delay, 3, "register map, section Error log");
  const int set_edge = bench.report + 2;
  const int write_cycle = bench.report + 2;

  // IRQ_STATUS.ERROR, already set by an earlier event, cleared as a new one comes
  bench.write(CLL_REG_IRQ_ENABLE, CLL_IRQ_ERROR);
  bench.clear_sweep(
      "IRQ_STATUS.ERROR", CLL_REG_IRQ_STATUS, CLL_IRQ_ERROR, set_edge,
      [&] {
        bench.drain_log();
        bench.empty_messages(1);
        bench.drain_log();
      },
      true);

  // The log full: the next entry is dropped, and the drop sets ERROR as well
  bench.drain_log();
  bench.fill_log();
  bench.write(CLL_REG_IRQ_STATUS, CLL_IRQ_ALL);
  bench.empty_messages(1);
  uint32_t status = bench.read(CLL_REG_IRQ_STATUS);
  uint32_t log_status = bench.read(CLL_REG_LOG_STATUS);
  checks.check(status == (CLL_IRQ_ERROR | CLL_IRQ_LOG_OVERFLOW), "IRQ_STATUS after a dropped entry",
               hex(status) + ", expected ERROR and LOG_OVERFLOW, because ERROR is also set when the log drops it");
  checks.check(log_status == (CLL_LOG_DEPTH | CLL_LOG_STATUS_OVERFLOW_MASK), "LOG_STATUS after a dropped entry",
               hex(log_status) + ", expected eight entries and OVERFLOW");

  // A dropped entry sets LOG_STATUS.OVERFLOW at the end of its write cycle, and
  // LOG_OVERFLOW shows from the same cycle
  int flag_delay = bench.first_seen(
      "LOG_STATUS.OVERFLOW", CLL_REG_LOG_STATUS,
      [&] { bench.write(CLL_REG_LOG_STATUS, CLL_LOG_STATUS_OVERFLOW_MASK); },
      [](uint32_t value) { return (value & CLL_LOG_STATUS_OVERFLOW_MASK) != 0; });
  bench.expect_lag("LOG_STATUS.OVERFLOW", flag_delay, 3, "register map, section Error log");
  int overflow_delay = bench.first_seen(
      "IRQ_STATUS.LOG_OVERFLOW", CLL_REG_IRQ_STATUS, [&] { bench.write(CLL_REG_IRQ_STATUS, CLL_IRQ_LOG_OVERFLOW); },
      [](uint32_t value) { return (value & CLL_IRQ_LOG_OVERFLOW) != 0; });
  bench.expect_lag("IRQ_STATUS.LOG_OVERFLOW", overflow_delay, 3, "register map, section Interrupt");

  bench.clear_sweep(
      "LOG_STATUS.OVERFLOW", CLL_REG_LOG_STATUS, CLL_LOG_STATUS_OVERFLOW_MASK, write_cycle + 1,
      [&] {
        bench.fill_log();
        bench.empty_messages(1);
      },
      false);
  // ERROR comes with every drop, so only LOG_OVERFLOW drives irq_o here
  bench.write(CLL_REG_IRQ_ENABLE, CLL_IRQ_LOG_OVERFLOW);
  bench.clear_sweep(
      "IRQ_STATUS.LOG_OVERFLOW", CLL_REG_IRQ_STATUS, CLL_IRQ_LOG_OVERFLOW, write_cycle + 1,
      [&] {
        bench.fill_log();
        bench.empty_messages(1);
      },
      true);

  // Writes that must leave the full log alone
  bench.fill_log();
  bench.write(CLL_REG_LOG_STATUS, CLL_LOG_STATUS_OVERFLOW_MASK);
  uint32_t unused = 0;
  bool error = false;
  bool done = pair.apb_write(kA, CLL_REG_LOG_DATA, 0xFFFFFFFF, 0xF, &error);
  checks.check(done && error, "PSLVERR on a write to LOG_DATA", "done " + std::to_string(done));
  bench.write(CLL_REG_LOG_STATUS, CLL_LOG_STATUS_COUNT_MASK);
  done = pair.apb_read(kA, 0x050, &unused, &error);
  checks.check(done && error, "PSLVERR on a read next to LOG_DATA", "done " + std::to_string(done));
  log_status = bench.read(CLL_REG_LOG_STATUS);
  checks.check(log_status == CLL_LOG_DEPTH, "log kept",
               "LOG_STATUS " + hex(log_status) +
                   " after a write to LOG_DATA, a write of ones to COUNT and an unmapped read, expected 8 entries");

  // LOG_DATA read against a new entry. The read removes its entry at the end of
  // its access phase, so the full log keeps an entry written in the access
  // phase and drops one written in the setup phase or before. The empty log
  // gives zero to a read set up in the write cycle or before and keeps the
  // entry, and the entry to a read set up after it, with the TIME of the write
  // cycle.
  for (bool full : {true, false}) {
    std::string outcome;
    for (int offset = -3; offset <= 2; offset++) {
      if (full) {
        bench.fill_log();
      } else {
        bench.drain_log();
      }
      bench.write(CLL_REG_LOG_STATUS, CLL_LOG_STATUS_OVERFLOW_MASK);
      Timeline line(pair);
      ApbOp* time = line.read(0, CLL_REG_TIME);
      line.empty(10, 0);
      int step = 12 + write_cycle + offset - 1;
      ApbOp* pop = line.read(step, CLL_REG_LOG_DATA);
      bool complete = line.run(std::max(step, 10) + 30);
      if (!complete || line.accepted[0].size() != 1) {
        checks.check(false, "LOG_DATA read meets an entry", "transfers complete " + std::to_string(complete));
        continue;
      }
      uint64_t written = line.accepted[0][0] + uint64_t(write_cycle);
      int actual = int(int64_t(line.setup(pop)) - int64_t(written));
      uint32_t stamp = uint32_t(time->rdata + (written - line.setup(time))) << CLL_LOG_TIME_SHIFT;
      uint32_t after = bench.read(CLL_REG_LOG_STATUS);
      uint32_t expected_status = 0, expected_data = 0;
      if (full) {
        expected_status = actual <= -1 ? CLL_LOG_DEPTH : (CLL_LOG_DEPTH - 1) | CLL_LOG_STATUS_OVERFLOW_MASK;
      } else {
        expected_status = actual <= 0 ? 1 : 0;
        expected_data = actual <= 0 ? 0 : stamp | CLL_LOG_EMPTY_MESSAGE;
      }
      // The full log holds entries of earlier messages, so only the code of the oldest is known
      uint32_t data = full ? pop->rdata & ~CLL_LOG_TIME_MASK : pop->rdata;
      if (full) expected_data = CLL_LOG_EMPTY_MESSAGE;
      outcome += " " + std::to_string(actual) + ":" + hex(after);
      checks.check(after == expected_status && data == expected_data,
                   full ? "LOG_DATA read of the full log meets an entry" : "LOG_DATA read of the empty log meets an entry",
                   "read set up " + std::to_string(actual) + " cycles after the write cycle of the new entry: LOG_STATUS " +
                       hex(after) + ", read returned " + hex(pop->rdata) + ", expected LOG_STATUS " +
                       hex(expected_status) + " and " + (full ? "code 4" : hex(expected_data)));
      pair.run_cycles(kSpacing);
    }
    checks.note(std::string("LOG_STATUS after a LOG_DATA read of the ") + (full ? "full" : "empty") +
                " log met a new entry, by setup cycle of the read against the write cycle:" + outcome);
  }

  // Every empty message taken is counted, merged or not
  bench.write(CLL_REG_IRQ_STATUS, CLL_IRQ_ALL);
  bench.write(CLL_REG_LOG_STATUS, CLL_LOG_STATUS_OVERFLOW_MASK);
  bench.drain_log();
  uint32_t empties = bench.read(CLL_REG_COUNTER(CLL_CNT_TX_EMPTY_MESSAGES));
  uint64_t taken = pair.source[kA][0].empty_times.size() - taken_before;
  checks.check(uint64_t(empties - empties_before) == taken, "TX_EMPTY_MESSAGES",
               std::to_string(empties - empties_before) + " counted, " + std::to_string(taken) + " taken at A");
}

// Phase: the same event again before its first entry is written. With nothing
// else waiting, the first entry is written in cycle 2 of its report and takes
// every repeat reported up to and including that cycle, so repeats 1 and 2
// cycles later merge and one 3 or 6 cycles later makes a second entry, written
// in cycle 2 of its own report. Each entry carries the TIME of its write cycle.

void phase_merge(MeetBench& bench, bool waiting) {
  LinkPair& pair = bench.pair;
  Checks& checks = bench.checks;
  checks.note(waiting ? "phase log merge while the first entry waits" : "phase log entries of repeated events");
  bench.write(CLL_REG_IRQ_STATUS, CLL_IRQ_ALL);
  bench.write(CLL_REG_LOG_STATUS, CLL_LOG_STATUS_OVERFLOW_MASK);
  bench.drain_log();
  if (!bench.calibrate()) return;
  bench.drain_log();
  const int write_cycle = bench.report + 2;

  const std::vector<int> gaps = waiting ? std::vector<int>{1, 2} : std::vector<int>{2, 3, 6};
  for (int gap : gaps) {
    uint32_t count_before = bench.read(CLL_REG_COUNTER(CLL_CNT_TX_EMPTY_MESSAGES));
    Timeline line(pair);
    ApbOp* time = line.read(0, CLL_REG_TIME);
    line.empty(4, 0);
    line.empty(4 + gap, 0);
    bool complete = line.run(gap + 30);
    uint32_t count = bench.read(CLL_REG_COUNTER(CLL_CNT_TX_EMPTY_MESSAGES)) - count_before;
    std::vector<uint32_t> entries;
    for (unsigned n = bench.log_count(); n > 0; n--) entries.push_back(bench.read(CLL_REG_LOG_DATA));
    int apart = line.accepted[0].size() == 2 ? int(line.accepted[0][1] - line.accepted[0][0]) : -1;
    std::string stamps, want;
    for (uint32_t entry : entries) stamps += " " + hex(entry);
    if (!complete || apart != gap) {
      checks.check(false, "merge timing",
                   "empty messages taken " + std::to_string(apart) + " cycles apart, expected " + std::to_string(gap));
      pair.run_cycles(kSpacing);
      continue;
    }

    // Entry TIME from the TIME read, one count per cycle
    std::vector<uint32_t> expected;
    for (size_t message = 0; message < 2; message++) {
      if (message == 1 && gap <= 2) break;
      uint64_t written = line.accepted[0][message] + uint64_t(write_cycle);
      uint32_t stamp = uint32_t(time->rdata + (written - line.setup(time))) << CLL_LOG_TIME_SHIFT;
      expected.push_back(stamp | CLL_LOG_EMPTY_MESSAGE);
      want += " " + hex(expected.back());
    }
    checks.check(count == 2 && entries == expected, "merge",
                 "empty messages taken " + std::to_string(gap) + " cycles apart: " + std::to_string(count) +
                     " counted, log" + (stamps.empty() ? std::string(" empty") : stamps) + "; expected 2 counted and" +
                     want);
    pair.run_cycles(kSpacing);
  }
}

// Runs prepare() and a timeline built by place(shift) until apart() finds its two edges equal.
// A positive shift delays the second action and a negative one the first, by the
// difference last seen. Returns the line that met, or nullptr after four tries.
std::unique_ptr<Timeline> meet(MeetBench& bench, const std::function<void()>& prepare,
                               const std::function<void(Timeline&, int)>& place,
                               const std::function<int64_t(const Timeline&)>& apart) {
  int shift = 0;
  for (int attempt = 0; attempt < 4; attempt++) {
    prepare();
    auto line = std::make_unique<Timeline>(bench.pair);
    place(*line, shift);
    line->run(60 + std::abs(shift));
    int64_t difference = apart(*line);
    bench.pair.run_cycles(kSpacing);
    if (difference == 0) return line;
    if (difference == INT64_MIN) return nullptr;
    shift += int(difference);
    bench.checks.note("not in one cycle, " + std::to_string(difference) + " cycles apart, so the next try moves by that");
  }
  return nullptr;
}

// Phase: empty and long messages ending together, on one channel each or on two

void phase_together(MeetBench& bench) {
  LinkPair& pair = bench.pair;
  Checks& checks = bench.checks;
  checks.note("phase events of several kinds or channels in one cycle");
  bench.write(CLL_REG_IRQ_STATUS, CLL_IRQ_ALL);
  bench.drain_log();
  for (int vc = 0; vc < kChannels; vc++) pair.sink[1][vc].max_message_slots = 20;

  auto last_edge = [](const std::vector<uint64_t>& edges) { return edges.size() == 1 ? int64_t(edges[0]) : -1; };
  auto log_entries = [&] {
    std::vector<uint32_t> entries;
    for (unsigned n = bench.log_count(); n > 0; n--)
      entries.push_back(bench.read(CLL_REG_LOG_DATA) & (CLL_LOG_CODE_MASK | CLL_LOG_CHANNEL_MASK));
    return entries;
  };
  auto text = [](const std::vector<uint32_t>& entries) {
    std::string result;
    for (uint32_t entry : entries)
      result += " " + std::to_string(entry & CLL_LOG_CODE_MASK) + "/" +
                std::to_string((entry & CLL_LOG_CHANNEL_MASK) >> CLL_LOG_CHANNEL_SHIFT);
    return result.empty() ? std::string(" none") : result;
  };

  // Counters before the try that met, and the log emptied for it
  uint32_t empties = 0, longs = 0;
  auto prepare = [&] {
    bench.drain_log();
    empties = bench.read(CLL_REG_COUNTER(CLL_CNT_TX_EMPTY_MESSAGES));
    longs = bench.read(CLL_REG_COUNTER(CLL_CNT_TX_LONG_MESSAGES));
  };

  // Empty messages on two channels: counted and logged once
  auto line = meet(
      bench, prepare,
      [](Timeline& timeline, int shift) {
        timeline.empty(2 + std::max(-shift, 0), 0);
        timeline.empty(2 + std::max(shift, 0), 1);
      },
      [&](const Timeline& timeline) {
        int64_t first = last_edge(timeline.accepted[0]), second = last_edge(timeline.accepted[1]);
        return first < 0 || second < 0 ? INT64_MIN : first - second;
      });
  uint32_t counted = bench.read(CLL_REG_COUNTER(CLL_CNT_TX_EMPTY_MESSAGES)) - empties;
  std::vector<uint32_t> entries = log_entries();
  checks.check(line && counted == 1 && entries == std::vector<uint32_t>{CLL_LOG_EMPTY_MESSAGE},
               "empty messages on two channels in one cycle",
               std::string(line ? "taken in one cycle" : "never taken in one cycle") + ": " + std::to_string(counted) +
                   " counted, log code/channel" + text(entries) + ", expected 1 counted and 4/0 once");

  // A long message on channel 1 and an empty one on channel 0 end together: two
  // entries in the order of their codes
  line = meet(
      bench, prepare,
      [](Timeline& timeline, int shift) {
        timeline.message(2 + std::max(-shift, 0), 1, 20);
        timeline.empty(2 + std::max(shift, 0), 0);
      },
      [&](const Timeline& timeline) {
        int64_t end = last_edge(timeline.ended[1]), empty = last_edge(timeline.accepted[0]);
        return end < 0 || empty < 0 ? INT64_MIN : end - empty;
      });
  uint32_t long_count = bench.read(CLL_REG_COUNTER(CLL_CNT_TX_LONG_MESSAGES)) - longs;
  counted = bench.read(CLL_REG_COUNTER(CLL_CNT_TX_EMPTY_MESSAGES)) - empties;
  entries = log_entries();
  checks.check(line && long_count == 1 && counted == 1 &&
                   entries == std::vector<uint32_t>{CLL_LOG_EMPTY_MESSAGE, CLL_LOG_LONG_MESSAGE},
               "empty and long message in one cycle",
               std::string(line ? "ended in one cycle" : "never ended in one cycle") + ": " +
                   std::to_string(long_count) + " long and " + std::to_string(counted) +
                   " empty counted, log code/channel" + text(entries) + ", expected 4/0 then 5/0");

  // Long messages ending on two channels: counted and logged once
  line = meet(
      bench, prepare,
      [](Timeline& timeline, int shift) {
        timeline.message(2 + std::max(-shift, 0), 0, 20);
        timeline.message(2 + std::max(shift, 0), 1, 20);
      },
      [&](const Timeline& timeline) {
        int64_t first = last_edge(timeline.ended[0]), second = last_edge(timeline.ended[1]);
        return first < 0 || second < 0 ? INT64_MIN : first - second;
      });
  long_count = bench.read(CLL_REG_COUNTER(CLL_CNT_TX_LONG_MESSAGES)) - longs;
  entries = log_entries();
  checks.check(line && long_count == 1 && entries == std::vector<uint32_t>{CLL_LOG_LONG_MESSAGE},
               "long messages on two channels in one cycle",
               std::string(line ? "ended in one cycle" : "never ended in one cycle") + ": " +
                   std::to_string(long_count) + " counted, log code/channel" + text(entries) +
                   ", expected 1 counted and 5/0 once");

  pair.drain(100000);
  for (int vc = 0; vc < kChannels; vc++) {
    pair.source[kA][vc].config = SourceConfig();
    pair.sink[1][vc].max_message_slots = kMaxMessageSlots;
  }
  bench.write(CLL_REG_IRQ_STATUS, CLL_IRQ_ALL);
}

// Phase: a message open on every channel from A to B when A's core is reset, so
// B truncates one message per channel at the same flit boundary and logs each

void phase_truncation(MeetBench& bench) {
  LinkPair& pair = bench.pair;
  Checks& checks = bench.checks;
  checks.note("phase truncation on every channel");
  for (int vc = 0; vc < kChannels; vc++) {
    SourceConfig& config = pair.source[kA][vc].config;
    config = SourceConfig();
    config.enabled = true;
    config.min_slots = 12;
    config.valid_prob = 0.5;
  }
  // B's log empty
  uint32_t status = 0, entry = 0;
  for (int n = 0; n < 16 && cases::read_reg(pair, 1, CLL_REG_LOG_STATUS, &status) &&
                  (status & CLL_LOG_STATUS_COUNT_MASK) != 0;
       n++)
    cases::read_reg(pair, 1, CLL_REG_LOG_DATA, &entry);
  uint32_t truncated_before = 0;
  cases::read_count(pair, 1, CLL_CNT_RX_TRUNCATED, &truncated_before);
  cases::write_reg(pair, 1, CLL_REG_LOG_STATUS, CLL_LOG_STATUS_OVERFLOW_MASK);

  // Each channel stops part way through a message
  bool held[kChannels] = {};
  int holding = 0;
  pair.run_until(
      [&] {
        for (int vc = 0; vc < kChannels; vc++) {
          Source& source = pair.source[kA][vc];
          const auto& sent = pair.board[kA][vc].sent;
          if (!held[vc] && source.busy() && !source.valid() && !sent.empty() && !sent.back().complete) {
            source.config.valid_prob = 0.0;
            held[vc] = true;
            holding++;
          }
        }
        return holding == kChannels;
      },
      20000);
  checks.check(holding == kChannels, "messages held open", std::to_string(holding) + " channels of A stopped inside a message");
  pair.run_cycles(600);
  uint64_t cut_before[kChannels];
  for (int vc = 0; vc < kChannels; vc++) cut_before[vc] = pair.board[kA][vc].truncated;

  pair.set_core_reset(kA, true);
  pair.run_cycles(40);
  pair.step_to_core_edge(kA);
  pair.set_core_reset(kA, false);
  bool up = pair.run_until([&] { return pair.link_up(); }, cases::kTrainCycles);
  checks.check(up, "training after the core reset", "both directions carry flits");
  pair.run_cycles(2000);

  std::vector<unsigned> cut;
  for (int vc = 0; vc < kChannels; vc++)
    if (pair.board[kA][vc].truncated > cut_before[vc]) cut.push_back(unsigned(vc));
  uint32_t truncated = 0;
  cases::read_count(pair, 1, CLL_CNT_RX_TRUNCATED, &truncated);
  std::vector<unsigned> logged;
  std::string seen;
  uint32_t count = 0;
  cases::read_reg(pair, 1, CLL_REG_LOG_STATUS, &count);
  for (unsigned n = count & CLL_LOG_STATUS_COUNT_MASK; n > 0; n--) {
    cases::read_reg(pair, 1, CLL_REG_LOG_DATA, &entry);
    unsigned code = entry & CLL_LOG_CODE_MASK, channel = (entry & CLL_LOG_CHANNEL_MASK) >> CLL_LOG_CHANNEL_SHIFT;
    seen += " " + std::to_string(code) + "/" + std::to_string(channel);
    if (code == CLL_LOG_TRUNCATED) logged.push_back(channel);
  }
  std::string expected;
  for (unsigned vc : cut) expected += " " + std::to_string(vc);
  checks.check(cut.size() == size_t(kChannels), "messages cut at B",
               std::to_string(cut.size()) + " of " + std::to_string(kChannels) + " channels ended a message early");
  checks.check(truncated - truncated_before == cut.size() && logged == cut && (count & CLL_LOG_STATUS_OVERFLOW_MASK) == 0,
               "truncations logged in channel order",
               "B RX_TRUNCATED " + std::to_string(truncated - truncated_before) + ", log code/channel" + seen +
                   "; expected code 10 for channels" + expected + " in that order");
  for (int vc = 0; vc < kChannels; vc++) pair.source[kA][vc].config = SourceConfig();
}

// Phase: counter writes, clears and saturation while a counter moves every cycle.
// Every channel of A waits for credit in every cycle, so TX_CREDIT_STALLS adds
// NUM_VC each cycle.

void phase_counters(MeetBench& bench) {
  LinkPair& pair = bench.pair;
  Checks& checks = bench.checks;
  checks.note("phase counter writes and clears against increments");
  const uint16_t stalls = CLL_REG_COUNTER(CLL_CNT_TX_CREDIT_STALLS);
  for (int vc = 0; vc < kChannels; vc++) {
    SourceConfig& config = pair.source[kA][vc].config;
    config = SourceConfig();
    config.enabled = true;
    config.min_slots = 4;
    pair.sink[1][vc].ready_prob = 0.0;
  }
  pair.run_cycles(8000);

  // The rate, from two reads
  Timeline rate(pair);
  ApbOp* first = rate.read(0, stalls);
  ApbOp* second = rate.read(1000, stalls);
  bool complete = rate.run(1010);
  uint64_t cycles = complete ? rate.setup(second) - rate.setup(first) : 0;
  uint64_t added = uint64_t(second->rdata - first->rdata);
  const uint32_t per_cycle = kChannels;
  checks.check(complete && added == per_cycle * cycles, "TX_CREDIT_STALLS rate",
               std::to_string(added) + " in " + std::to_string(cycles) + " cycles with " + std::to_string(kChannels) +
                   " channels waiting for credit");

  // A write, then reads back to back: the write wins over the increment of its
  // last cycle, and each read returns the value of its setup phase
  struct Load {
    uint32_t value;
    const char* what;
  };
  const Load loads[] = {{0x00012345, "write against an increment"},
                        {0xFFFFFFFF - 2 * per_cycle - 1, "saturation in one step of several events"},
                        {0xFFFFFFFF - 2 * per_cycle, "reaching 0xffffffff exactly"}};
  for (const Load& load : loads) {
    Timeline line(pair);
    ApbOp* write = line.write(0, stalls, load.value);
    std::vector<ApbOp*> reads;
    for (int i = 0; i < 4; i++) reads.push_back(line.read(0, stalls));
    complete = line.run(20);
    std::string seen, want, cycles_after;
    bool ok = complete;
    for (size_t i = 0; complete && i < reads.size(); i++) {
      uint64_t after = line.setup(reads[i]) - line.done.at(write);
      uint64_t expected = std::min<uint64_t>(uint64_t(load.value) + per_cycle * after, 0xFFFFFFFFull);
      ok = ok && reads[i]->rdata == expected;
      seen += " " + hex(reads[i]->rdata);
      want += " " + hex(uint32_t(expected));
      cycles_after += " " + std::to_string(after);
    }
    checks.check(ok, std::string("TX_CREDIT_STALLS ") + load.what,
                 "wrote " + hex(load.value) + ", reads set up" + cycles_after +
                     " cycles after the write's last edge:" + seen + ", expected" + want);
  }

  // CLEAR_COUNTERS wins over the increment of its last cycle, and clears a quiet counter
  bench.write(CLL_REG_COUNTER(CLL_CNT_TX_LONG_MESSAGES), 7);
  Timeline clear(pair);
  ApbOp* control = clear.write(0, CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_CLEAR_COUNTERS_MASK);
  ApbOp* after_one = clear.read(0, stalls);
  ApbOp* after_two = clear.read(0, stalls);
  ApbOp* quiet = clear.read(0, CLL_REG_COUNTER(CLL_CNT_TX_LONG_MESSAGES));
  complete = clear.run(20);
  if (complete) {
    uint64_t one = clear.setup(after_one) - clear.done.at(control);
    uint64_t two = clear.setup(after_two) - clear.done.at(control);
    checks.check(after_one->rdata == per_cycle * one && after_two->rdata == per_cycle * two && quiet->rdata == 0,
                 "CLEAR_COUNTERS against an increment",
                 "TX_CREDIT_STALLS " + hex(after_one->rdata) + " and " + hex(after_two->rdata) + " read " +
                     std::to_string(one) + " and " + std::to_string(two) + " cycles after the write, expected " +
                     hex(uint32_t(per_cycle * one)) + " and " + hex(uint32_t(per_cycle * two)) +
                     "; TX_LONG_MESSAGES " + hex(quiet->rdata) + ", expected 0");
  } else {
    checks.check(false, "CLEAR_COUNTERS against an increment", "transfers did not complete");
  }

  // Write-1 bits in a byte whose strobe is clear keep their value
  uint32_t retrains = bench.read(CLL_REG_COUNTER(CLL_CNT_LT_RETRAINS));
  uint32_t before = bench.read(stalls);
  bench.write(CLL_REG_CONTROL, CLL_CONTROL_RETRAIN_MASK | CLL_CONTROL_CLEAR_COUNTERS_MASK, 0x2);
  bench.write(CLL_REG_CONTROL, CLL_CONTROL_RETRAIN_MASK | CLL_CONTROL_CLEAR_COUNTERS_MASK, 0x0);
  pair.run_cycles(200);
  uint32_t later = bench.read(stalls);
  uint32_t control_value = bench.read(CLL_REG_CONTROL);
  uint32_t state = bench.read(CLL_REG_STATUS) & CLL_STATUS_STATE_MASK;
  uint32_t retrains_after = bench.read(CLL_REG_COUNTER(CLL_CNT_LT_RETRAINS));
  checks.check(later > before && control_value == CLL_CONTROL_LINK_ENABLE_MASK && state == CLL_STATE_ACTIVE &&
                   retrains_after == retrains,
               "PSTRB on CONTROL",
               "after writes of RETRAIN and CLEAR_COUNTERS with PSTRB 0010 and 0000: TX_CREDIT_STALLS " + hex(before) +
                   " then " + hex(later) + ", CONTROL " + hex(control_value) + ", STATE " + std::to_string(state) +
                   ", LT_RETRAINS " + std::to_string(retrains) + " then " + std::to_string(retrains_after));

  for (int vc = 0; vc < kChannels; vc++) {
    pair.source[kA][vc].config = SourceConfig();
    pair.sink[1][vc].ready_prob = 1.0;
  }
  pair.drain(400000);
  pair.run_cycles(2000);
}

// Phase: core reset of A with the interrupt raised, a transfer set up in reset,
// and the registers read from the first cycle after it

void phase_reset(MeetBench& bench) {
  LinkPair& pair = bench.pair;
  Checks& checks = bench.checks;
  checks.note("phase core reset of A");
  struct Setting {
    uint16_t address;
    uint32_t value, reset;
    const char* name;
  };
  const Setting settings[] = {{CLL_REG_REPLAY_TIMEOUT, 2000, CLL_REPLAY_TIMEOUT_RESET, "REPLAY_TIMEOUT"},
                              {CLL_REG_REPLAY_LIMIT, 9, CLL_REPLAY_LIMIT_RESET, "REPLAY_LIMIT"},
                              {CLL_REG_RENAK_INTERVAL, 600, kRenakIntervalReset, "RENAK_INTERVAL"},
                              {CLL_REG_TRAIN_TIMEOUT, 120000, CLL_TRAIN_TIMEOUT_RESET, "TRAIN_TIMEOUT"},
                              {CLL_REG_RETRAIN_BAD_FLITS, 5, CLL_RETRAIN_BAD_FLITS_RESET, "RETRAIN_BAD_FLITS"},
                              {CLL_REG_IRQ_ENABLE, CLL_IRQ_ALL, 0, "IRQ_ENABLE"},
                              {CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK, CLL_CONTROL_LINK_ENABLE_MASK, "CONTROL"},
                              {CLL_REG_IRQ_STATUS, 0, 0, "IRQ_STATUS"},
                              {CLL_REG_LOG_STATUS, 0, 0, "LOG_STATUS"},
                              {CLL_REG_LOG_DATA, 0, 0, "LOG_DATA"}};
  for (const Setting& setting : settings)
    if (setting.address != CLL_REG_IRQ_STATUS && setting.address != CLL_REG_LOG_STATUS &&
        setting.address != CLL_REG_LOG_DATA)
      bench.write(setting.address, setting.value);
  bench.empty_messages(2);
  bench.write(CLL_REG_COUNTER(CLL_CNT_TX_LONG_MESSAGES), 0x55);
  pair.run_cycles(4);
  checks.check(pair.irq(kA), "irq_o before the reset", "high with ERROR set and enabled");

  // irq_o falls with the reset
  pair.step_to_core_edge(kA);
  pair.set_core_reset(kA, true);
  bool low_at_once = !pair.irq(kA);
  bool low_throughout = true;
  for (int i = 0; i < 40; i++) {
    pair.step_to_core_edge(kA);
    low_throughout = low_throughout && !pair.irq(kA);
  }
  checks.check(low_at_once && low_throughout, "irq_o in core reset",
               "low when the reset is asserted " + std::to_string(low_at_once) + ", low for 40 cycles " +
                   std::to_string(low_throughout));

  // The reset input rises after edge k, the logic leaves reset on edge k + 2,
  // and a read set up in the cycle after edge k + 1 takes one wait state
  Timeline line(pair);
  ApbOp* in_reset = line.read(0, CLL_REG_REPLAY_LIMIT);
  std::vector<std::pair<ApbOp*, const Setting*>> reads;
  ApbOp* time = line.read(0, CLL_REG_TIME);
  for (const Setting& setting : settings) reads.push_back({line.read(0, setting.address), &setting});
  std::vector<ApbOp*> counters;
  for (unsigned index = 0; index < CLL_COUNTERS; index++) counters.push_back(line.read(0, CLL_REG_COUNTER(index)));
  pair.set_core_reset(kA, false);
  uint64_t released = pair.core_cycles(kA);
  bool complete = line.run(2 * int(CLL_COUNTERS + 20) + 10);
  if (!complete) {
    checks.check(false, "APB after the core reset", "transfers did not complete");
    return;
  }
  checks.check(line.setup(in_reset) == released + 1 && in_reset->wait_cycles == 1 && !in_reset->error &&
                   in_reset->rdata == CLL_REPLAY_LIMIT_RESET,
               "transfer set up in reset",
               "setup " + std::to_string(int64_t(line.setup(in_reset)) - int64_t(released)) +
                   " edges after the reset input rose, " + std::to_string(in_reset->wait_cycles) +
                   " wait states, PSLVERR " + std::to_string(in_reset->error) + ", read " + hex(in_reset->rdata) +
                   "; expected one wait state and the reset value " + hex(CLL_REPLAY_LIMIT_RESET));
  uint64_t expected_time = line.setup(time) - (released + 2);
  checks.check(time->rdata == expected_time && time->wait_cycles == 0, "TIME after the core reset",
               hex(time->rdata) + " read " + std::to_string(expected_time) +
                   " cycles after the logic left reset, expected that count");
  for (const auto& item : reads)
    checks.check(item.first->rdata == item.second->reset && !item.first->error, std::string("reset value ") + item.second->name,
                 "A " + hex(item.first->rdata) + " after the core reset, expected " + hex(item.second->reset));
  std::string nonzero;
  for (unsigned index = 0; index < CLL_COUNTERS; index++)
    if (counters[index]->rdata != 0) nonzero += " " + std::to_string(index) + "=" + hex(counters[index]->rdata);
  checks.check(nonzero.empty(), "counters after the core reset", nonzero.empty() ? "all zero" : "nonzero:" + nonzero);
  pair.run_cycles(2);
  checks.check(!pair.irq(kA), "irq_o after the core reset", "low with IRQ_STATUS and IRQ_ENABLE at zero");

  // The link comes back with A fresh
  bool up = pair.run_until([&] { return pair.link_up(); }, cases::kTrainCycles);
  checks.check(up, "training after the core reset", "both directions carry flits");
}

// Phase: LINK_ENABLE cleared on an active link, alone and with RETRAIN, and
// RETRAIN written in reset and during training. None of these may raise a
// training event at A, and a RETRAIN outside active is not kept.

struct TrainingMarks {
  uint32_t retrains = 0, link_down = 0, failures = 0, degrades = 0;
};

TrainingMarks training_marks(MeetBench& bench) {
  TrainingMarks marks;
  marks.retrains = bench.read(CLL_REG_COUNTER(CLL_CNT_LT_RETRAINS));
  marks.link_down = bench.read(CLL_REG_COUNTER(CLL_CNT_LT_LINK_DOWN));
  marks.failures = bench.read(CLL_REG_COUNTER(CLL_CNT_LT_TRAIN_FAILURES));
  marks.degrades = bench.read(CLL_REG_COUNTER(CLL_CNT_LT_DEGRADES));
  return marks;
}

// No retrain, link down, training failure or degrade at A since the marks, in
// the counters, IRQ_STATUS and the log
void expect_no_training_event(MeetBench& bench, const TrainingMarks& before, const std::string& when) {
  Checks& checks = bench.checks;
  TrainingMarks after = training_marks(bench);
  uint32_t status = bench.read(CLL_REG_IRQ_STATUS);
  std::string codes;
  bool logged = false;
  for (unsigned n = bench.log_count(); n > 0; n--) {
    unsigned code = bench.read(CLL_REG_LOG_DATA) & CLL_LOG_CODE_MASK;
    codes += " " + std::to_string(code);
    logged = logged || code == CLL_LOG_TRAIN_FAIL || code == CLL_LOG_LINK_DOWN;
  }
  const uint32_t training_bits = CLL_IRQ_RETRAIN | CLL_IRQ_LINK_DOWN | CLL_IRQ_DEGRADE;
  checks.check(after.retrains == before.retrains && after.link_down == before.link_down &&
                   after.failures == before.failures && after.degrades == before.degrades &&
                   (status & training_bits) == 0 && !logged,
               "no training event " + when,
               "LT_RETRAINS " + std::to_string(after.retrains - before.retrains) + ", LT_LINK_DOWN " +
                   std::to_string(after.link_down - before.link_down) + ", LT_TRAIN_FAILURES " +
                   std::to_string(after.failures - before.failures) + ", LT_DEGRADES " +
                   std::to_string(after.degrades - before.degrades) + " added, IRQ_STATUS " + hex(status) +
                   ", log codes" + (codes.empty() ? std::string(" none") : codes) +
                   "; expected no count, no RETRAIN, LINK_DOWN or DEGRADE bit and no code 11 or 12");
}

void clear_flags(MeetBench& bench) {
  bench.write(CLL_REG_IRQ_STATUS, CLL_IRQ_ALL);
  bench.write(CLL_REG_LOG_STATUS, CLL_LOG_STATUS_OVERFLOW_MASK);
  bench.drain_log();
}

unsigned read_state(MeetBench& bench) { return bench.read(CLL_REG_STATUS) & CLL_STATUS_STATE_MASK; }

// LINK_ENABLE set again, and the link active at A. The wire monitors still
// hold the session from before the clear, so we wait on STATUS first.
bool enable(MeetBench& bench, const std::string& name) {
  LinkPair& pair = bench.pair;
  bench.write(CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK);
  uint64_t start = pair.core_cycles(kA);
  unsigned state = read_state(bench);
  while (state != CLL_STATE_ACTIVE && pair.core_cycles(kA) - start < cases::kTrainCycles) {
    pair.run_cycles(50);
    state = read_state(bench);
  }
  bool active = bench.checks.check(state == CLL_STATE_ACTIVE, name + " at A",
                                   "STATUS.STATE " + std::to_string(state) + " after " +
                                       std::to_string(pair.core_cycles(kA) - start) + " cycles");
  return pair.wait_link_up(cases::kTrainCycles, name) && active;
}

void phase_control(MeetBench& bench) {
  LinkPair& pair = bench.pair;
  Checks& checks = bench.checks;
  checks.note("phase LINK_ENABLE and RETRAIN");
  bench.write(CLL_REG_IRQ_ENABLE, CLL_IRQ_LINK_DOWN | CLL_IRQ_RETRAIN);
  const int hold = 3000;

  // LINK_ENABLE cleared on an active link: reset state, and no link down
  clear_flags(bench);
  TrainingMarks marks = training_marks(bench);
  bench.write(CLL_REG_CONTROL, 0);
  pair.run_cycles(hold);
  unsigned state = read_state(bench);
  uint32_t control = bench.read(CLL_REG_CONTROL);
  checks.check(state == CLL_STATE_RESET && control == 0, "LINK_ENABLE cleared in active",
               "STATUS.STATE " + std::to_string(state) + ", CONTROL " + hex(control) + " after " +
                   std::to_string(hold) + " cycles, expected reset state and 0");
  checks.check(!pair.irq(kA), "irq_o after LINK_ENABLE cleared", "low with LINK_DOWN and RETRAIN enabled");
  expect_no_training_event(bench, marks, "after LINK_ENABLE cleared in active");
  if (!enable(bench, "training after LINK_ENABLE set again")) return;
  pair.run_cycles(2000);

  // LINK_ENABLE 0 with RETRAIN 1 on an active link: reset state, no retrain
  clear_flags(bench);
  marks = training_marks(bench);
  bench.write(CLL_REG_CONTROL, CLL_CONTROL_RETRAIN_MASK);
  pair.run_cycles(hold);
  state = read_state(bench);
  control = bench.read(CLL_REG_CONTROL);
  checks.check(state == CLL_STATE_RESET && control == 0, "LINK_ENABLE 0 with RETRAIN 1 in active",
               "STATUS.STATE " + std::to_string(state) + ", CONTROL " + hex(control) + " after " +
                   std::to_string(hold) + " cycles, expected reset state and 0");
  checks.check(!pair.irq(kA), "irq_o after LINK_ENABLE 0 with RETRAIN 1", "low with LINK_DOWN and RETRAIN enabled");
  expect_no_training_event(bench, marks, "after LINK_ENABLE 0 with RETRAIN 1 in active");

  // RETRAIN alone in reset state
  marks = training_marks(bench);
  bench.write(CLL_REG_CONTROL, CLL_CONTROL_RETRAIN_MASK);
  pair.run_cycles(200);
  state = read_state(bench);
  checks.check(state == CLL_STATE_RESET, "RETRAIN in reset state", "STATUS.STATE " + std::to_string(state));
  expect_no_training_event(bench, marks, "after RETRAIN in reset state");

  // RETRAIN during training, acting in the cycle after the write. A STATUS read
  // set up two cycles later shows the state of the cycle after that, so detect,
  // lock or configure there means training was not yet active when the request
  // acted.
  bench.write(CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK);
  unsigned seen = read_state(bench);
  for (int n = 0; n < 20000 && seen != CLL_STATE_LOCK && seen != CLL_STATE_ACTIVE; n++) seen = read_state(bench);
  checks.check(seen == CLL_STATE_LOCK, "lock before the RETRAIN", "STATUS.STATE " + std::to_string(seen));
  marks = training_marks(bench);
  Timeline line(pair);
  line.write(0, CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_RETRAIN_MASK);
  ApbOp* first = line.read(0, CLL_REG_STATUS);
  ApbOp* second = line.read(0, CLL_REG_STATUS);
  bool complete = line.run(20);
  unsigned before = first->rdata & CLL_STATUS_STATE_MASK, after = second->rdata & CLL_STATUS_STATE_MASK;
  bool training = after >= CLL_STATE_DETECT && after <= CLL_STATE_CONFIGURE;
  checks.check(complete && training && line.setup(second) == line.setup(first) + 2, "RETRAIN written during training",
               "STATUS.STATE " + std::to_string(before) + " and " + std::to_string(after) +
                   " in the cycles before and after the request acted, expected detect, lock or configure");
  if (!enable(bench, "training after the RETRAIN")) return;
  pair.run_cycles(3000);
  state = read_state(bench);
  uint32_t status = bench.read(CLL_REG_IRQ_STATUS);
  checks.check(state == CLL_STATE_ACTIVE && (status & CLL_IRQ_LINK_UP) != 0, "active after the RETRAIN",
               "STATUS.STATE " + std::to_string(state) + ", IRQ_STATUS " + hex(status) +
                   ", expected active and LINK_UP set");
  expect_no_training_event(bench, marks, "after the RETRAIN written during training");

  // The same RETRAIN in active retrains, so the checks above can see one
  clear_flags(bench);
  marks = training_marks(bench);
  bench.write(CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_RETRAIN_MASK);
  pair.run_cycles(20);
  uint32_t retrains = bench.read(CLL_REG_COUNTER(CLL_CNT_LT_RETRAINS)) - marks.retrains;
  status = bench.read(CLL_REG_IRQ_STATUS);
  checks.check(retrains == 1 && (status & CLL_IRQ_RETRAIN) != 0 && pair.irq(kA), "RETRAIN written in active",
               "LT_RETRAINS " + std::to_string(retrains) + " added, IRQ_STATUS " + hex(status) + ", irq_o " +
                   std::to_string(pair.irq(kA)) + "; expected one retrain, RETRAIN set and irq_o high");
  enable(bench, "training after the RETRAIN in active");
  bench.write(CLL_REG_IRQ_STATUS, CLL_IRQ_ALL);
  bench.write(CLL_REG_IRQ_ENABLE, 0);
}

}  // namespace

int test_regs_top_meet(Checks& checks, uint64_t seed, bool trace) {
  PairOptions options = cases::options(seed, trace, "regs_top_meet");
  LinkPair pair(checks, options);
  MeetBench bench(pair, checks);
  if (!cases::bring_up(pair, "training")) return 1;
  pair.run_cycles(2000);

  phase_flags(bench);
  phase_merge(bench, false);
  phase_together(bench);
  phase_counters(bench);
  phase_reset(bench);
  phase_truncation(bench);

  cases::traffic(pair, 0.8, 0.8);
  pair.run_cycles(4000);
  pair.drain(400000);
  pair.finish();
  return 0;
}

int test_regs_top_merge(Checks& checks, uint64_t seed, bool trace) {
  PairOptions options = cases::options(seed, trace, "regs_top_merge");
  LinkPair pair(checks, options);
  MeetBench bench(pair, checks);
  if (!cases::bring_up(pair, "training")) return 1;
  pair.run_cycles(2000);
  phase_merge(bench, true);
  cases::traffic(pair, 0.8, 0.8);
  pair.run_cycles(4000);
  pair.drain(400000);
  pair.finish();
  return 0;
}

int test_regs_top_control(Checks& checks, uint64_t seed, bool trace) {
  PairOptions options = cases::options(seed, trace, "regs_top_control");
  LinkPair pair(checks, options);
  MeetBench bench(pair, checks);
  if (!cases::bring_up(pair, "training")) return 1;
  pair.run_cycles(2000);
  phase_control(bench);
  cases::traffic(pair, 0.8, 0.8);
  pair.run_cycles(4000);
  pair.drain(400000);
  pair.finish();
  return 0;
}

}  // namespace tb
