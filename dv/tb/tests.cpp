// Link tests on two instances: dv/tb/run.sh <test> [seed]

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>

#include "case_tests.h"
#include "cll_regs.h"
#include "link_pair.h"
#include "loop_probe.h"
#include "nak_bound.h"
#include "register_map.h"
#include "tests_regs.h"

namespace tb {
int test_window_wrap(Checks& checks, uint64_t seed, bool trace);
int test_lost_flit_run(Checks& checks, uint64_t seed, bool trace);
int test_credit_start(Checks& checks, uint64_t seed, bool trace);
int test_empty_tlast(Checks& checks, uint64_t seed, bool trace);
int test_nak_train_lost(Checks& checks, uint64_t seed, bool trace, bool lose_copies);
int test_configure_race(Checks& checks, uint64_t seed, bool trace);
int test_stale_replay_wrap(Checks& checks, uint64_t seed, bool trace);
int test_ack_behind_resume(Checks& checks, uint64_t seed, bool trace);
int test_lane_loss_sweep(Checks& checks, uint64_t seed, bool trace);
int test_lane_loss_remask(Checks& checks, uint64_t seed, bool trace);
int test_gbn_pass(Checks& checks, uint64_t seed, bool trace, bool lose_renewal, bool renak_off);
int test_lane_corrupt(Checks& checks, uint64_t seed, bool trace, bool timer_off);
int test_duplex_goodput(Checks& checks, uint64_t seed, bool trace);
void no_retrain(LinkPair& pair, Checks& checks, const std::string& name);
void flit_log(LinkPair& pair, bool wanted);
int test_duplex_latency(Checks& checks, uint64_t seed, bool trace);
int test_lane_stall(Checks& checks, uint64_t seed, bool trace, bool long_gap, bool b_idle);
int test_restart_drop_credit(Checks& checks, uint64_t seed, bool trace);
int test_truncate_presented(Checks& checks, uint64_t seed, bool trace);
int test_restart_rebase_held(Checks& checks, uint64_t seed, bool trace);
int test_hold_across_retrain(Checks& checks, uint64_t seed, bool trace);
int test_null_word_wait(Checks& checks, uint64_t seed, bool trace);
int test_long_message(Checks& checks, uint64_t seed, bool trace);
int test_truncate_race(Checks& checks, uint64_t seed, bool trace);
int test_restart_drop_whole(Checks& checks, uint64_t seed, bool trace);
int test_restart_credit_lost(Checks& checks, uint64_t seed, bool trace);
int test_double_restart(Checks& checks, uint64_t seed, bool trace);
int test_disable_in_lock(Checks& checks, uint64_t seed, bool trace);
int test_disable_in_configure(Checks& checks, uint64_t seed, bool trace);
int test_disable_in_configure_ready(Checks& checks, uint64_t seed, bool trace);
int test_reset_ack_withheld(Checks& checks, uint64_t seed, bool trace);
int test_partner_retrain_idle(Checks& checks, uint64_t seed, bool trace);
int test_partner_retrain_unacked(Checks& checks, uint64_t seed, bool trace);
int test_partner_retrain_bad_flits(Checks& checks, uint64_t seed, bool trace);
int test_phy_reset_core_reset(Checks& checks, uint64_t seed, bool trace);
int test_phy_reset_timing(Checks& checks, uint64_t seed, bool trace);
int test_reset_train(Checks& checks, uint64_t seed, bool trace, const std::string& name);
int test_recovery(Checks& checks, uint64_t seed, bool trace, const std::string& name);
int test_width(Checks& checks, uint64_t seed, bool trace, const std::string& name);
int test_disable_ready_partner(Checks& checks, uint64_t seed, bool trace);
int test_disable_each_step(Checks& checks, uint64_t seed, bool trace);
int test_lane_locked_left_out(Checks& checks, uint64_t seed, bool trace);
int test_rx_fec_limits(Checks& checks, uint64_t seed, bool trace);
int test_rx_seq_window(Checks& checks, uint64_t seed, bool trace);
int test_rx_port_stall(Checks& checks, uint64_t seed, bool trace);
int test_rx_reorder_edge(Checks& checks, uint64_t seed, bool trace);
int test_rx_latency_phases(Checks& checks, uint64_t seed, bool trace);
int test_tx_credit_edge(Checks& checks, uint64_t seed, bool trace);
int test_tx_channel_block(Checks& checks, uint64_t seed, bool trace);
int test_credit_loop(Checks& checks, uint64_t seed, bool trace);
int test_tx_held_slot(Checks& checks, uint64_t seed, bool trace);
int test_tx_credit_vc_range(Checks& checks, uint64_t seed, bool trace);
int test_mix(Checks& checks, uint64_t seed, bool trace);
int test_lanes_audit_stripe(Checks& checks, uint64_t seed, bool trace);
int test_lanes_audit_skew(Checks& checks, uint64_t seed, bool trace);
int test_lanes_audit_skew_change(Checks& checks, uint64_t seed, bool trace);
int test_lanes_audit_causes(Checks& checks, uint64_t seed, bool trace, bool narrow);
int test_lanes_audit_skew_between(Checks& checks, uint64_t seed, bool trace);
int test_lanes_audit_gap(Checks& checks, uint64_t seed, bool trace);
int test_lanes_audit_cap(Checks& checks, uint64_t seed, bool trace);
int test_lanes_audit_step_events(Checks& checks, uint64_t seed, bool trace);
int test_lanes_audit_outside(Checks& checks, uint64_t seed, bool trace);
int test_lanes_audit_slow_ack(Checks& checks, uint64_t seed, bool trace);
int test_lanes_audit_cause_race(Checks& checks, uint64_t seed, bool trace);
int test_limit_zero(Checks& checks, uint64_t seed, bool trace, bool renak_off);
namespace {

constexpr uint64_t kTrainCycles = 300000;  // core cycles allowed for one training

PairOptions default_options(uint64_t seed, bool trace, const std::string& name) {
  PairOptions options;
  options.seed = seed;
  options.trace = trace;
  options.trace_prefix = name;
  std::mt19937_64 rng(seed * 7919 + 17);
  for (auto& per_side : options.skew)
    for (auto& skew : per_side) skew = int(rng() % 17);
  return options;
}

void print_skew(Checks& checks, const PairOptions& options) {
  for (int side = 0; side < kSides; side++) {
    std::string text = std::string(side ? "B->A" : "A->B") + " lane skew (words):";
    for (int lane = 0; lane < kLanes; lane++) text += " " + std::to_string(options.skew[side][lane]);
    if (options.reversed[side]) text += ", lanes reversed";
    checks.note(text);
  }
}

bool bring_up(LinkPair& pair, const std::string& name) {
  pair.run_cycles(8);
  pair.set_lane_reset(0, false);
  pair.set_lane_reset(1, false);
  pair.run_cycles(3);
  pair.set_core_reset(0, false);
  pair.set_core_reset(1, false);
  return pair.wait_link_up(kTrainCycles, name);
}

void mixed_traffic(LinkPair& pair, double ready_prob) {
  for (int side = 0; side < kSides; side++)
    for (int vc = 0; vc < kChannels; vc++) {
      SourceConfig& config = pair.source[side][vc].config;
      config = SourceConfig();
      config.enabled = true;
      config.valid_prob = 0.8;
      config.null_slot_prob = 0.1;
      config.empty_last_prob = 0.05;
      config.message_gap_max = 4;
    }
  pair.set_ready_prob(ready_prob);
}

// Register access: a known read-only value and an error on an unmapped address
void apb_basics(LinkPair& pair, Checks& checks) {
  if (!regs::kKnown) {
    checks.check(false, "APB", "register header sw/cll_regs.h not found");
    return;
  }
  for (int side = 0; side < kSides; side++) {
    const std::string name = std::string("APB ") + (side ? "B" : "A");
    uint32_t data = 0;
    bool error = false;
    bool done = pair.apb_read(side, regs::kIdAddress, &data, &error);
    char text[120];
    std::snprintf(text, sizeof(text), "ID read 0x%08x, expected 0x%08x", data, regs::kIdValue);
    checks.check(done && !error && data == regs::kIdValue, name + " ID", done ? text : "no PREADY");

    done = pair.apb_read(side, regs::kUnmappedAddress, &data, &error);
    std::snprintf(text, sizeof(text), "read of unmapped 0x%03x, PSLVERR %d", regs::kUnmappedAddress, error);
    checks.check(done && error, name + " unmapped read", done ? text : "no PREADY");

    done = pair.apb_write(side, regs::kUnmappedAddress, 0xFFFFFFFF, 0xF, &error);
    std::snprintf(text, sizeof(text), "write to unmapped 0x%03x, PSLVERR %d", regs::kUnmappedAddress, error);
    checks.check(done && error, name + " unmapped write", done ? text : "no PREADY");

    // PSTRB on a writable register, restored afterwards
    uint32_t before = 0;
    done = pair.apb_read(side, regs::kStrobeAddress, &before, &error);
    uint32_t value = before ^ regs::kStrobeFlip;
    bool write_done = pair.apb_write(side, regs::kStrobeAddress, value, 0x1, &error);
    uint32_t after = 0;
    bool read_done = pair.apb_read(side, regs::kStrobeAddress, &after, &error);
    uint32_t expected = (before & ~0xFFu) | (value & 0xFFu);
    std::snprintf(text, sizeof(text), "0x%08x, byte 0 written with PSTRB 0001: read 0x%08x, expected 0x%08x",
                  before, after, expected);
    checks.check(done && write_done && read_done && after == expected, name + " PSTRB", text);
    pair.apb_write(side, regs::kStrobeAddress, before, 0xF, &error);
  }
}

// A statistics counter over APB; a failed read fails the check that uses it
bool read_counter(LinkPair& pair, int side, unsigned index, uint32_t* value) {
  bool error = false;
  *value = 0;
  return regs::kKnown && pair.apb_read(side, regs::counter(index), value, &error) && !error;
}

void counter_check(LinkPair& pair, Checks& checks, int side, unsigned index, const std::string& name,
                   const std::function<bool(uint32_t)>& expect, const std::string& expected) {
  uint32_t value = 0;
  bool ok = read_counter(pair, side, index, &value);
  std::string text = std::string(side ? "B " : "A ") + name + " counter " +
                     (ok ? std::to_string(value) : std::string("not readable")) + ", expected " + expected;
  checks.check(ok && expect(value), "counter " + name, text);
}

// clean_x4: training and mixed traffic both ways on a clean channel

int test_clean_x4(Checks& checks, uint64_t seed, bool trace) {
  PairOptions options = default_options(seed, trace, "clean_x4");
  LinkPair pair(checks, options);
  print_skew(checks, options);
  if (!bring_up(pair, "training")) return 1;
  checks.check(pair.monitor[0].width() == kLanes && pair.monitor[1].width() == kLanes, "width",
               "x" + std::to_string(pair.monitor[0].width()) + " both ways");

  mixed_traffic(pair, 0.8);
  pair.run_cycles(30000);
  apb_basics(pair, checks);
  pair.drain(200000);
  pair.finish();
  return 0;
}

// fill: slot fill of new data flits under backlog

void fill_phase(LinkPair& pair, Checks& checks, const std::string& name, uint64_t warm, uint64_t window) {
  pair.run_cycles(warm);
  pair.monitor[0].start_window();
  pair.monitor[1].start_window();
  uint64_t start = pair.now();
  pair.run_cycles(window);
  const uint64_t elapsed = pair.now() - start;
  for (int side = 0; side < kSides; side++) {
    const WireMonitor& monitor = pair.monitor[side];
    const uint64_t flit = cases::flit_time_ps(monitor.width());
    double flit_times = double(elapsed) / double(flit);
    double fill = monitor.window_new_data
                      ? 100.0 * double(monitor.window_slots) / (14.0 * double(monitor.window_new_data))
                      : 0.0;
    char text[200];
    std::snprintf(text, sizeof(text), "slot fill: %.2f%% (target >= 97%%) over %llu new data flits", fill,
                  (unsigned long long)monitor.window_new_data);
    std::string direction = side ? " B->A" : " A->B";
    checks.check(monitor.window_new_data > 1000 && fill >= 97.0, "fill " + name + direction, text);

    // Under backlog a new data flit should leave in every flit time
    std::snprintf(text, sizeof(text), "%llu new data flits in %.0f flit times of %g ns at x%d",
                  (unsigned long long)monitor.window_new_data, flit_times, double(flit) / 1000, monitor.width());
    checks.check(double(monitor.window_new_data) >= 0.99 * flit_times, "flit rate " + name + direction, text);
  }
}

int test_fill(Checks& checks, uint64_t seed, bool trace) {
  PairOptions options = default_options(seed, trace, "fill");
  LinkPair pair(checks, options);
  print_skew(checks, options);
  if (!bring_up(pair, "training")) return 1;
  pair.set_ready_prob(1.0);
  checks.note("slot fill is counted on new data flits at the sender's PHY port, which on a clean channel is "
              "what the receiver gets");

  auto configure = [&pair](int channel, int min_slots, int max_slots, bool every_other) {
    for (int side = 0; side < kSides; side++) {
      SourceConfig& config = pair.source[side][channel].config;
      config = SourceConfig();
      config.enabled = true;
      config.min_slots = min_slots;
      config.max_slots = max_slots;
      config.every_other_cycle = every_other;
    }
  };

  for (int vc = 0; vc < kChannels; vc++) configure(vc, 1, 16, false);
  fill_phase(pair, checks, "16-256 B on every channel", 4000, 20000);

  configure(0, 1, 1, false);
  for (int vc = 1; vc < kChannels; vc++) configure(vc, 1, 16, false);
  fill_phase(pair, checks, "ch0 16 B only", 4000, 20000);

  configure(0, 1, 1, false);
  for (int vc = 1; vc < kChannels; vc++) configure(vc, 16, 16, false);
  fill_phase(pair, checks, "ch0 16 B, others 256 B", 4000, 20000);

  for (int vc = 0; vc < kChannels; vc++) configure(vc, 1, 16, true);
  fill_phase(pair, checks, "word every other cycle", 4000, 20000);

  pair.drain(200000);
  pair.finish();
  return 0;
}

// latency: last lane word of a clean flit at B to its message's first word at B

int test_latency(Checks& checks, uint64_t seed, bool trace) {
  PairOptions options = default_options(seed, trace, "latency");
  LinkPair pair(checks, options);
  print_skew(checks, options);
  if (!bring_up(pair, "training")) return 1;
  pair.set_ready_prob(1.0);
  for (int side = 0; side < kSides; side++)
    for (int vc = 0; vc < kChannels; vc++) {
      SourceConfig& config = pair.source[side][vc].config;
      config = SourceConfig();
      config.enabled = true;
      config.message_gap_max = 120;
    }
  pair.measure_latency = true;
  pair.run_cycles(40000);
  pair.measure_latency = false;

  int worst = 0;
  double sum = 0;
  std::map<int, int> histogram;
  for (int value : pair.latencies) {
    worst = std::max(worst, value);
    sum += value;
    histogram[value]++;
  }
  std::string spread;
  for (const auto& bin : histogram) spread += " " + std::to_string(bin.first) + ":" + std::to_string(bin.second);
  checks.note("core cycles from the B edge that takes the flit's last lane word to the B edge that makes the "
              "message's first word visible; histogram" + spread);
  char text[160];
  std::snprintf(text, sizeof(text), "receive latency x%d: max %d cycles (target <= 12 at x4), mean %.2f over %zu flits",
                pair.monitor[0].width(), worst, pair.latencies.empty() ? 0.0 : sum / double(pair.latencies.size()),
                pair.latencies.size());

  // The target is stated at x4, so other widths are only measured
  if (kLanes == 4) {
    checks.check(pair.latencies.size() >= 200 && worst <= 12, "latency", text);
  } else {
    checks.note(std::string("MEASURED ") + text);
    checks.check(pair.latencies.size() >= 200, "latency samples", text);
  }
  checks.check(pair.latency_unmatched == 0, "latency probes", std::to_string(pair.latency_unmatched) +
                                                                 " flits without a receive time");
  pair.drain(200000);
  pair.finish();
  return 0;
}

// Resets of one domain in mid-traffic

int test_reset(Checks& checks, uint64_t seed, bool trace, int side, bool core, bool blocked = false) {
  std::string name = std::string(core ? "reset_core_" : "reset_lane_") + (side ? "b" : "a") + (blocked ? "_blocked" : "");
  const char* who = side ? "B" : "A";
  PairOptions options = default_options(seed, trace, name);
  LinkPair pair(checks, options);
  print_skew(checks, options);
  if (!bring_up(pair, "training")) return 1;
  mixed_traffic(pair, 0.7);
  for (int s = 0; s < kSides; s++)
    for (int vc = 0; vc < kChannels; vc++) pair.source[s][vc].config.min_slots = 4;

  std::mt19937_64 rng(seed);
  pair.run_cycles(6000 + rng() % 3000);

  // The partner's channel 0 master port stalls, so its buffer holds slots and a
  // half-delivered message when the reset comes
  int partner = 1 - side;
  if (blocked) {
    pair.sink[partner][0].ready_prob = 0.0;
    pair.run_cycles(3000);
    checks.note(std::string(partner ? "B" : "A") + " m_axis ch0 stalled from 3000 cycles before the reset");
  }
  uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
  uint64_t fresh_before = pair.monitor[0].fresh_restarts + pair.monitor[1].fresh_restarts;
  uint64_t reset_end = 0;
  ApbOp first_read;
  first_read.address = regs::kKnown ? regs::kIdAddress : 0;

  if (core) {
    pair.set_core_reset(side, true);
    pair.apb[side].hold_access_in_reset(first_read.address);
    pair.access_now(side, nullptr);
    pair.run_cycles(40);
    pair.step_to_core_edge(side);
    pair.set_core_reset(side, false);
    reset_end = pair.now();
    pair.access_now(side, &first_read);
  } else {
    pair.set_lane_reset(side, true);
    for (int i = 0; i < 30; i++) pair.step_to_lane_edge(side);
    pair.set_lane_reset(side, false);
    reset_end = pair.now();
    pair.step_to_core_edge(side);
    pair.access_now(side, &first_read);
  }
  checks.note(std::string(core ? "core" : "lane") + " reset of " + who + " released at " +
              std::to_string(double(reset_end) * 1e-6) + " us");

  bool apb_done = pair.run_until([&first_read] { return first_read.done; }, 2000);
  if (!apb_done) pair.apb[side].drop();
  char text[160];
  std::snprintf(text, sizeof(text), "read issued in the first cycle after reset: %s, data 0x%08x, PSLVERR %d",
                apb_done ? "completed" : "no PREADY", first_read.rdata, first_read.error);
  bool data_ok = !regs::kKnown || first_read.rdata == regs::kIdValue;
  checks.check(apb_done && !first_read.error && data_ok && regs::kKnown, "APB after reset", text);

  bool retrained = pair.run_until(
      [&] {
        return pair.monitor[0].trainings > trainings[0] && pair.monitor[1].trainings > trainings[1] &&
               pair.link_up();
      },
      kTrainCycles);
  checks.check(retrained, "retrain after reset", retrained ? "both directions trained again" : "no new training");
  if (blocked) {
    pair.run_cycles(2000);
    pair.sink[partner][0].ready_prob = 0.7;
  }
  uint64_t fresh = pair.monitor[0].fresh_restarts + pair.monitor[1].fresh_restarts - fresh_before;
  if (core)
    checks.check(fresh > 0, "fresh restart", std::to_string(fresh) + " sequence restarts seen on the wire");
  else
    checks.check(fresh == 0, "no fresh restart", std::to_string(fresh) + " sequence restarts seen on the wire");

  pair.run_cycles(8000);
  pair.drain(300000);

  // The words offered in the first cycle after the reset were taken and delivered
  int offered = 0;
  for (int vc = 0; vc < kChannels; vc++)
    for (const SentMessage& message : pair.board[side][vc].sent)
      if (message.first_time > reset_end) {
        offered++;
        break;
      }
  if (core) {
    counter_check(pair, checks, partner, regs::kPartnerFresh, "partner fresh",
                  [](uint32_t value) { return value >= 1; }, "at least 1");
    uint64_t truncated = 0;
    for (int vc = 0; vc < kChannels; vc++) truncated += pair.board[side][vc].truncated;
    counter_check(pair, checks, partner, regs::kRxTruncated, "truncated messages",
                  [truncated](uint32_t value) { return value == truncated; },
                  std::to_string(truncated) + " as seen at the master ports");
  }
  checks.check(offered == kChannels, "first-cycle words",
               std::to_string(offered) + " of " + std::to_string(kChannels) + " channels took a message after the reset");
  pair.finish();
  return 0;
}

// Backlog on every channel both ways, sinks always ready
void backlog_traffic(LinkPair& pair) {
  for (int side = 0; side < kSides; side++)
    for (int vc = 0; vc < kChannels; vc++) {
      SourceConfig& config = pair.source[side][vc].config;
      config = SourceConfig();
      config.enabled = true;
    }
  pair.set_ready_prob(1.0);
}

std::string count_text(const char* what, uint64_t value) {
  return std::string(what) + " " + std::to_string(value);
}

// errors: correctable symbol errors and bursts, then uncorrectable flits

int test_errors(Checks& checks, uint64_t seed, bool trace) {
  PairOptions options = default_options(seed, trace, "errors");
  LinkPair pair(checks, options);
  print_skew(checks, options);
  if (!bring_up(pair, "training")) return 1;
  mixed_traffic(pair, 0.9);

  // NAKs of every number, with each side as the receiver
  const uint64_t interval = CLL_RENAK_INTERVAL_RESET;
  NakBound naks_a(pair, 0, interval), naks_b(pair, 1, interval);
  NakBound* naks[kSides] = {&naks_a, &naks_b};
  pair.flit_observer = [&naks](const FlitInfo& info, bool corrupted, uint64_t received) {
    for (NakBound* bound : naks) bound->observe(info, corrupted, received);
  };

  for (auto& direction : pair.channel) {
    direction.errors.symbol_error_rate = 1e-3;
    direction.errors.burst_rate = 1e-3;
  }
  uint64_t sent_before[kSides], replays_before[kSides], selective_before[kSides], gbn_before[kSides],
      trainings_before[kSides];
  for (int side = 0; side < kSides; side++) {
    sent_before[side] = pair.sent_flits[side];
    replays_before[side] = pair.monitor[side].replays;
    selective_before[side] = naks[side]->selective_sent;
    gbn_before[side] = naks[side]->gbn_sent;
    trainings_before[side] = pair.monitor[side].trainings;
  }
  const uint64_t phase_cycles = 30000;
  pair.run_cycles(phase_cycles);
  uint64_t flits = 0, replays = 0;
  for (int side = 0; side < kSides; side++) {
    flits += pair.sent_flits[side] - sent_before[side];
    replays += pair.monitor[side].replays - replays_before[side];
  }
  uint64_t symbols = pair.channel[0].symbol_errors + pair.channel[1].symbol_errors;
  uint64_t bursts = pair.channel[0].bursts + pair.channel[1].bursts;
  char text[320];
  std::snprintf(text, sizeof(text), "%llu symbol errors and %llu bursts over %llu flits, %llu flits replayed",
                (unsigned long long)symbols, (unsigned long long)bursts, (unsigned long long)flits,
                (unsigned long long)replays);

  // About a quarter of all flits carry an error here, and only the rare
  // codeword with three or more hits may need a replay, so one replayed flit in
  // 200 is allowed. A receiver whose reorder buffer is shorter than the flits
  // in flight over one round trip must answer such a loss with go-back-N, so
  // that direction is allowed what its NAKs can ask for instead. A selective
  // NAK or a timer expiry resends one flit, and the timer expires at most once
  // per REPLAY_TIMEOUT. A go-back-N NAK resends its flit and every later one
  // sent, which are unacknowledged flits and so fewer than the sender's
  // REPLAY_DEPTH, and a resume costs the same. NAKs are counted as the
  // receiver sent them, which includes any lost on the way.
  double allowance = 0;
  std::string basis;
  const uint64_t flit_ps = cases::flit_time_ps(pair.monitor[0].width());
  const uint64_t in_flight = pair.rtt_samples ? (pair.rtt_min + flit_ps - 1) / flit_ps : 0;
  for (int sender = 0; sender < kSides; sender++) {
    int receiver = 1 - sender;
    uint64_t sent = pair.sent_flits[sender] - sent_before[sender];
    uint64_t resent = pair.monitor[sender].replays - replays_before[sender];
    char part[240];
    if (uint64_t(kReorderDepth[receiver]) < in_flight) {
      uint64_t selective = naks[receiver]->selective_sent - selective_before[receiver];
      uint64_t gbn = naks[receiver]->gbn_sent - gbn_before[receiver];
      uint64_t resumes = pair.monitor[sender].trainings - trainings_before[sender];
      uint64_t timer = phase_cycles / CLL_REPLAY_TIMEOUT_RESET + 1;
      double cost = double(selective + timer + (gbn + resumes) * uint64_t(kReplayDepth[sender]));
      allowance += cost;
      std::snprintf(part, sizeof(part),
                    "%s %llu replayed of %llu, go-back-N cost %.0f (%llu selective NAKs, %llu timer expiries at most, "
                    "%llu go-back-N NAKs and %llu resumes at %d flits)",
                    sender ? "B->A" : "A->B", (unsigned long long)resent, (unsigned long long)sent, cost,
                    (unsigned long long)selective, (unsigned long long)timer, (unsigned long long)gbn,
                    (unsigned long long)resumes, kReplayDepth[sender]);
    } else {
      allowance += double(sent) / 200.0;
      std::snprintf(part, sizeof(part), "%s %llu replayed of %llu, one in 200", sender ? "B->A" : "A->B",
                    (unsigned long long)resent, (unsigned long long)sent);
    }
    basis += std::string(basis.empty() ? "" : "; ") + part;
  }
  checks.note("correctable phase: " + basis + ", " + std::to_string(in_flight) +
              " flits in flight over the least round trip");
  std::printf("MEASURED errors correctable phase: %llu flits replayed of %llu, bound %.0f\n",
              (unsigned long long)replays, (unsigned long long)flits, allowance);
  checks.check(symbols > 1000 && double(replays) <= allowance, "correctable errors", text);
  for (int side = 0; side < kSides; side++)
    counter_check(pair, checks, side, regs::kRxCorrectedSymbols, "corrected symbols",
                  [](uint32_t value) { return value > 0; }, "above 0");

  for (auto& direction : pair.channel) direction.errors.flit_corrupt_rate = 2e-3;
  pair.run_cycles(30000);
  for (auto& direction : pair.channel) direction.errors = ErrorConfig();
  std::snprintf(text, sizeof(text), "%llu flits made uncorrectable, %llu flits replayed in all",
                (unsigned long long)(pair.corrupted[0] + pair.corrupted[1]),
                (unsigned long long)(pair.monitor[0].replays + pair.monitor[1].replays));
  checks.check(pair.corrupted[0] + pair.corrupted[1] > 10 && pair.monitor[0].replays + pair.monitor[1].replays > 0,
               "uncorrectable flits replayed", text);
  uint64_t corrupted_a = pair.corrupted[0];
  counter_check(pair, checks, 1, regs::kRxUncorrectable, "uncorrectable",
                [corrupted_a](uint32_t value) { return value > 0 && value <= corrupted_a + 100; },
                "above 0 and near the " + std::to_string(corrupted_a) + " flits damaged A->B");
  pair.drain(300000);

  // Retrains and their replay-limit share, for the log
  for (int side = 0; side < kSides; side++) {
    uint32_t limit = 0, retrains = 0;
    if (read_counter(pair, side, regs::kTxReplayLimit, &limit) && read_counter(pair, side, regs::kRetrains, &retrains))
      checks.note(std::string(side ? "B" : "A") + " counters: replay limit reached " + std::to_string(limit) +
                  " times, " + std::to_string(retrains) + " retrains");
  }

  // No number NAKed more often than the re-NAK rules allow. The bound is
  // judged where a receiver is shorter than its partner's window, and only
  // logged elsewhere.
  pair.flit_observer = nullptr;
  for (int receiver = 0; receiver < kSides; receiver++) {
    NakBound& bound = *naks[receiver];
    bound.finish();
    std::snprintf(text, sizeof(text),
                  "%zu numbers NAKed by %s, %llu selective and %llu go-back-N NAKs, at most %d and %d for one number, "
                  "%llu over the bound",
                  bound.closed.size(), receiver ? "B" : "A", (unsigned long long)bound.selective_sent,
                  (unsigned long long)bound.gbn_sent, bound.selective_max, bound.gbn_max,
                  (unsigned long long)bound.violations);
    std::printf("MEASURED errors: %s\n", text);
    for (const auto& line : bound.violation_text) checks.note("over the bound: " + line);
    if (kReorderDepth[receiver] < kReplayDepth[1 - receiver])
      checks.check(bound.violations == 0, std::string("NAK bound at ") + (receiver ? "B" : "A"), text);
  }
  pair.finish();
  return 0;
}

// goodput: 1% of flits uncorrectable in bursts against an error-free run

struct GoodputRun {
  uint64_t slots = 0, corrupted = 0, flits = 0;
  double least_round_trip = 0;  // ps
};

// With prefix_cycles set, the run stops that long after the traffic starts and
// only measures the round trip. It is then the same run as the full one up to
// that point, because both draw the same random numbers.
bool goodput_run(Checks& checks, uint64_t seed, bool trace, double share, const uint64_t delay_ps[kSides],
                 uint64_t prefix_cycles, GoodputRun* result) {
  const std::string name = share > 0 ? "errored run" : "error-free run";
  PairOptions options = default_options(seed, trace && !prefix_cycles, share > 0 ? "goodput_errors" : "goodput_clean");
  for (int side = 0; side < kSides; side++) options.channel_delay_ps[side] = delay_ps[side];
  LinkPair pair(checks, options);
  LoopProbe probe(pair);
  flit_log(pair, !prefix_cycles);
  if (!bring_up(pair, "training, " + name)) return false;
  backlog_traffic(pair);
  for (auto& direction : pair.channel) {
    direction.errors.flit_share = share;
    direction.errors.flit_burst_min = 1;
    direction.errors.flit_burst_max = 8;
  }
  if (prefix_cycles) {
    pair.run_cycles(prefix_cycles);
    result->least_round_trip = double(pair.rtt_min);
    return pair.rtt_samples > 0;
  }
  pair.run_cycles(5000);
  probe.clear_figures();
  uint64_t slots_before = pair.delivered_slots[1];
  uint64_t corrupted_before = pair.corrupted[0], flits_before = pair.sent_flits[0];
  pair.run_cycles(60000);
  result->slots = pair.delivered_slots[1] - slots_before;
  result->corrupted = pair.corrupted[0] - corrupted_before;
  result->flits = pair.sent_flits[0] - flits_before;
  pair.flit_observer = nullptr;
  probe.finish();
  probe.report(checks, "goodput " + name, share > 0);
  for (auto& direction : pair.channel) direction.errors = ErrorConfig();
  pair.drain(300000);
  no_retrain(pair, checks, "goodput " + name);
  pair.finish();

  char text[200];
  std::snprintf(text, sizeof(text),
                "goodput %s round trip: min %.3f ns, max %.3f ns (least required 400 to 408 ns), channel delay "
                "A->B %.3f ns, B->A %.3f ns",
                name.c_str(), double(pair.rtt_min) / 1000, double(pair.rtt_max) / 1000,
                double(delay_ps[0]) / 1000, double(delay_ps[1]) / 1000);
  std::printf("MEASURED %s\n", text);
  checks.check(pair.rtt_samples > 0 && pair.rtt_min >= 400000 && pair.rtt_min <= 408000, "round trip", text);
  result->least_round_trip = double(pair.rtt_min);
  return true;
}

// Channel delays of both runs, from prefixes of the error-free run
RoundTripSetting goodput_delays(Checks& checks, uint64_t seed, const uint64_t start_ps[kSides]) {
  auto measure = [seed](const uint64_t delay_ps[kSides], double* round_trip) {
    Checks scratch;
    GoodputRun run;
    bool ok = goodput_run(scratch, seed, false, 0.0, delay_ps, 8000, &run);
    *round_trip = run.least_round_trip;
    return ok;
  };
  RoundTripSetting setting = calibrate_round_trip(checks, start_ps, measure);
  char text[200];
  std::snprintf(text, sizeof(text),
                "both runs: channel delay A->B %.3f ns, B->A %.3f ns, least round trip %.3f ns after %d error-free "
                "runs",
                double(setting.delay_ps[0]) / 1000, double(setting.delay_ps[1]) / 1000, setting.round_trip_ns,
                setting.runs);
  checks.check(setting.found, "round trip calibration", text);
  return setting;
}

int test_goodput(Checks& checks, uint64_t seed, bool trace) {
  print_skew(checks, default_options(seed, false, "goodput"));
  // 1% of the flits each way, in bursts of 1 to 8 flits
  const double share = 0.01;
  const uint64_t start_ps[kSides] = {35 * kLanePeriod, 35 * kLanePeriod};
  RoundTripSetting setting = goodput_delays(checks, seed, start_ps);

  GoodputRun clean, errored;
  goodput_run(checks, seed, trace, 0.0, setting.delay_ps, 0, &clean);
  goodput_run(checks, seed, trace, share, setting.delay_ps, 0, &errored);
  double ratio = clean.slots ? 100.0 * double(errored.slots) / double(clean.slots) : 0.0;
  double damaged = errored.flits ? 100.0 * double(errored.corrupted) / double(errored.flits) : 0.0;
  char text[220];
  std::snprintf(text, sizeof(text),
                "goodput: %.2f%% of error-free (target >= 97%%), %llu vs %llu slots delivered at B, "
                "%.2f%% of A->B flits uncorrectable",
                ratio, (unsigned long long)errored.slots, (unsigned long long)clean.slots, damaged);
  checks.check(damaged >= 0.9 && damaged <= 1.2, "uncorrectable share", text);
  checks.check(clean.slots > 0 && ratio >= 97.0, "goodput", text);
  return 0;
}

// Corner cases driven by corrupting chosen flits on the wire

bool is_nak_for(const cll_ref::Lcw& lcw, uint16_t seq) { return lcw.nak_seq == seq && lcw.nak_seq != lcw.ack; }

int test_wrap_replay(Checks& checks, uint64_t seed, bool trace) {
  PairOptions options = default_options(seed, trace, "wrap_replay");
  LinkPair pair(checks, options);
  if (!bring_up(pair, "training")) return 1;
  backlog_traffic(pair);

  // First copies of 1021, 1023 and 1 after the wrap, so replays straddle it
  std::map<uint16_t, int> targets = {{1021, 0}, {1023, 0}, {1, 0}};
  uint64_t new_flits = 0;
  pair.corrupt_hook = [&](const FlitInfo& info) {
    if (info.side != 0 || !info.lcw.is_data) return false;
    auto target = targets.find(info.lcw.seq);
    if (info.is_new) new_flits++;
    if (target == targets.end() || new_flits < 1000) return false;
    target->second++;
    return info.is_new;
  };
  bool wrapped = pair.run_until([&] { return new_flits > 1200; }, 200000);
  checks.check(wrapped, "sequence wrap", std::to_string(new_flits) + " new data flits A->B");
  int replayed = 0;
  for (const auto& target : targets) replayed += target.second >= 2;
  checks.check(replayed == int(targets.size()), "selective replay across the wrap",
               std::to_string(replayed) + " of 3 corrupted flits sent again, " +
                   std::to_string(pair.monitor[0].replays) + " A->B flits replayed in all");
  pair.corrupt_hook = nullptr;
  pair.drain(300000);
  pair.finish();
  return 0;
}

int test_replay_timer(Checks& checks, uint64_t seed, bool trace) {
  PairOptions options = default_options(seed, trace, "replay_timer");
  LinkPair pair(checks, options);
  if (!bring_up(pair, "training")) return 1;
  backlog_traffic(pair);
  pair.run_cycles(2000);

  int target = -1, copies = 0;
  uint64_t naks_dropped_after_replay = 0, naks_passed_after_replay = 0;
  pair.corrupt_hook = [&](const FlitInfo& info) {
    if (info.side == 0 && info.lcw.is_data) {
      if (target < 0 && info.is_new) target = info.lcw.seq;
      if (info.lcw.seq != target) return false;
      copies++;
      return copies <= 2;  // the original and the first replay
    }
    if (info.side == 1 && target >= 0 && is_nak_for(info.lcw, uint16_t(target))) {
      if (copies < 2) return false;
      if (copies == 2) {
        naks_dropped_after_replay++;
        return true;
      }
      naks_passed_after_replay++;
    }
    return false;
  };
  bool recovered = pair.run_until([&] { return copies >= 3; }, 100000);
  char text[200];
  std::snprintf(text, sizeof(text), "flit %d sent %d times, %llu NAKs for it lost after its first replay",
                target, copies, (unsigned long long)naks_dropped_after_replay);
  checks.check(recovered && naks_passed_after_replay == 0, "replay timer recovery", text);
  counter_check(pair, checks, 0, regs::kTxReplayTimeouts, "replay timeouts", [](uint32_t value) { return value >= 1; },
                "at least 1");
  pair.corrupt_hook = nullptr;
  pair.drain(300000);
  pair.finish();
  return 0;
}

int test_reorder_overflow(Checks& checks, uint64_t seed, bool trace) {
#if TB_B_REORDER_DEPTH < TB_REPLAY_DEPTH
  PairOptions options = default_options(seed, trace, "reorder_overflow");
  LinkPair pair(checks, options);
  checks.note("A built with REPLAY_DEPTH " + std::to_string(kReplayDepth[0]) + ", B with REORDER_DEPTH " +
              std::to_string(kReorderDepth[1]));
  if (!bring_up(pair, "training")) return 1;
  backlog_traffic(pair);
  pair.run_cycles(2000);
  int target = -1;
  uint64_t gbn = 0, copies = 0;
  pair.corrupt_hook = [&](const FlitInfo& info) {
    if (info.side == 1 && info.lcw.nak_gbn) gbn++;
    if (info.side == 0 && info.is_replay && info.lcw.seq == target) copies++;
    if (info.side != 0 || !info.is_new || target >= 0) return false;
    target = info.lcw.seq;
    return true;
  };
  bool seen = pair.run_until([&] { return gbn > 0; }, 50000);
  checks.check(seen, "go-back-N NAK after reorder overflow", std::to_string(gbn) + " flits from B with nak_gbn set");
  counter_check(pair, checks, 1, regs::kRxReorderOverflows, "reorder overflows",
                [](uint32_t value) { return value >= 1; }, "at least 1");
  pair.drain(300000);
  pair.corrupt_hook = nullptr;

  // What the overflow cost the sender, for the log
  checks.note("flit " + std::to_string(target) + " resent " + std::to_string(copies) + " times, " +
              std::to_string(gbn) + " flits from B with nak_gbn set");
  uint32_t gbn_received = 0, limit = 0, retrains = 0;
  if (read_counter(pair, 0, regs::kTxGbnReceived, &gbn_received) && read_counter(pair, 0, regs::kTxReplayLimit, &limit) &&
      read_counter(pair, 0, regs::kRetrains, &retrains))
    checks.note("A counters: " + std::to_string(gbn_received) + " go-back-N NAKs received, replay limit reached " +
                std::to_string(limit) + " times, " + std::to_string(retrains) + " retrains");
  pair.finish();
#else
  checks.check(false, "reorder_overflow", "needs the build with REORDER_DEPTH below REPLAY_DEPTH (run.sh builds it)");
  (void)seed;
  (void)trace;
#endif
  return 0;
}

int run_lane_loss(Checks& checks, uint64_t seed, bool trace, bool during_replay, const std::string& name) {
  PairOptions options = default_options(seed, trace, name);
  LinkPair pair(checks, options);
  if (!bring_up(pair, "training")) return 1;
  mixed_traffic(pair, 0.9);
  pair.run_cycles(4000);
  uint64_t trainings = pair.monitor[0].trainings;
  int target = -1;
  bool lost = false;
  const int dead_lane = kLanes - 1;
  if (during_replay) {
    pair.corrupt_hook = [&](const FlitInfo& info) {
      if (info.side != 0 || !info.lcw.is_data) return false;
      if (target < 0 && info.is_new) {
        target = info.lcw.seq;
        return true;
      }
      if (!lost && info.is_replay && info.lcw.seq == target) {
        pair.channel[0].lost[dead_lane] = true;
        lost = true;
      }
      return false;
    };
    pair.run_until([&] { return lost; }, 50000);
    checks.check(lost, "lane lost during replay", "B receive lane " + std::to_string(dead_lane));
  } else {
    pair.channel[0].lost[dead_lane] = true;
    checks.note("B receive lane " + std::to_string(dead_lane) + " lost");
  }
  bool degraded = pair.run_until(
      [&] { return pair.monitor[0].trainings > trainings && pair.link_up() && pair.monitor[0].width() < kLanes; },
      4 * kTrainCycles);
  checks.check(degraded, "degrade",
               "width A->B x" + std::to_string(pair.monitor[0].width()) + ", B->A x" +
                   std::to_string(pair.monitor[1].width()));
  pair.corrupt_hook = nullptr;
  uint32_t degrades[kSides] = {};
  bool readable = read_counter(pair, 0, regs::kDegrades, &degrades[0]) && read_counter(pair, 1, regs::kDegrades, &degrades[1]);
  checks.check(readable && degrades[0] + degrades[1] >= 1, "counter degrades",
               "A " + std::to_string(degrades[0]) + ", B " + std::to_string(degrades[1]) + ", expected at least 1 in all");
  pair.run_cycles(10000);
  pair.drain(400000);
  pair.finish();
  return 0;
}

// A lost data flit followed only by idle flits, under light traffic
int test_lost_tail(Checks& checks, uint64_t seed, bool trace) {
  PairOptions options = default_options(seed, trace, "lost_tail");
  LinkPair pair(checks, options);
  if (!bring_up(pair, "training")) return 1;
  for (int side = 0; side < kSides; side++)
    for (int vc = 0; vc < kChannels; vc++) {
      SourceConfig& config = pair.source[side][vc].config;
      config = SourceConfig();
      config.enabled = true;
      config.message_gap_max = 400;
    }
  uint64_t lost = 0;
  pair.corrupt_hook = [&](const FlitInfo& info) {
    if (info.side != 0 || !info.is_new || pair.rng() % 10 != 0) return false;
    lost++;
    return true;
  };
  pair.run_cycles(40000);
  pair.corrupt_hook = nullptr;
  pair.drain(300000);
  checks.check(lost > 20 && pair.monitor[0].replays >= lost, "lost flits resent",
               std::to_string(lost) + " new data flits lost A->B, " + std::to_string(pair.monitor[0].replays) +
                   " replayed, " + std::to_string(pair.monitor[0].idle) + " idle flits");
  pair.finish();
  return 0;
}

int test_credit_corrupt(Checks& checks, uint64_t seed, bool trace) {
  PairOptions options = default_options(seed, trace, "credit_corrupt");
  LinkPair pair(checks, options);
  if (!bring_up(pair, "training")) return 1;
  backlog_traffic(pair);
  for (int vc = 0; vc < kChannels; vc++) pair.sink[1][vc].ready_prob = 0.3;
  uint64_t dropped = 0;
  pair.corrupt_hook = [&](const FlitInfo& info) {
    if (info.side != 1 || info.lcw.credit_vc != 0) return false;
    if (pair.rng() % 4 == 0) return false;
    dropped++;
    return true;
  };
  pair.run_cycles(40000);
  pair.corrupt_hook = nullptr;
  checks.check(dropped > 100, "credit fields lost", std::to_string(dropped) + " B->A flits carrying ch0 credit corrupted");
  pair.drain(300000);
  pair.finish();
  return 0;
}

int test_training_payload(Checks& checks, uint64_t seed, bool trace) {
  PairOptions options = default_options(seed, trace, "training_payload");
  LinkPair pair(checks, options);
  if (!bring_up(pair, "training")) return 1;
  mixed_traffic(pair, 1.0);
  for (int side = 0; side < kSides; side++)
    for (int vc = 0; vc < kChannels; vc++) {
      pair.source[side][vc].config.training_payload_prob = 0.5;
      pair.source[side][vc].config.null_slot_prob = 0.0;
    }
  uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
  pair.run_cycles(30000);
  checks.check(pair.monitor[0].trainings == trainings[0] && pair.monitor[1].trainings == trainings[1],
               "no retrain on training words in payload",
               std::to_string(pair.monitor[0].trainings - trainings[0] + pair.monitor[1].trainings - trainings[1]) +
                   " trainings during traffic");
  pair.drain(300000);
  pair.finish();
  return 0;
}

int test_reversal(Checks& checks, uint64_t seed, bool trace) {
  PairOptions options = default_options(seed, trace, "reversal");
  options.reversed[0] = true;
  options.reversed[1] = true;
  LinkPair pair(checks, options);
  print_skew(checks, options);
  if (!bring_up(pair, "training")) return 1;
  checks.check(pair.monitor[0].width() == kLanes && pair.monitor[1].width() == kLanes, "width",
               "x" + std::to_string(pair.monitor[0].width()) + " both ways");
  mixed_traffic(pair, 0.8);
  pair.run_cycles(20000);
  pair.drain(200000);
  pair.finish();
  return 0;
}

struct TestEntry {
  const char* name;
  std::function<int(Checks&, uint64_t, bool)> run;
};

const std::vector<TestEntry>& registry() {
  static const std::vector<TestEntry> tests = {
      {"clean_x4", test_clean_x4},
      {"fill", test_fill},
      {"latency", test_latency},
      {"reset_core_a", [](Checks& c, uint64_t s, bool t) { return test_reset(c, s, t, 0, true); }},
      {"reset_core_b", [](Checks& c, uint64_t s, bool t) { return test_reset(c, s, t, 1, true); }},
      {"reset_lane_a", [](Checks& c, uint64_t s, bool t) { return test_reset(c, s, t, 0, false); }},
      {"reset_lane_b", [](Checks& c, uint64_t s, bool t) { return test_reset(c, s, t, 1, false); }},
      {"reset_core_a_blocked", [](Checks& c, uint64_t s, bool t) { return test_reset(c, s, t, 0, true, true); }},
      {"errors", test_errors},
      {"lost_tail", test_lost_tail},
      {"goodput", test_goodput},
      {"duplex_goodput", test_duplex_goodput},
      {"duplex_latency", test_duplex_latency},
      {"wrap_replay", test_wrap_replay},
      {"window_wrap", test_window_wrap},
      {"replay_timer", test_replay_timer},
      {"reorder_overflow", test_reorder_overflow},
      {"gbn_resend_lost", [](Checks& c, uint64_t s, bool t) { return test_gbn_pass(c, s, t, false, false); }},
      {"gbn_nak_lost", [](Checks& c, uint64_t s, bool t) { return test_gbn_pass(c, s, t, true, false); }},
      {"gbn_nak_lost_timer", [](Checks& c, uint64_t s, bool t) { return test_gbn_pass(c, s, t, true, true); }},
      {"lane_fail_replay", [](Checks& c, uint64_t s, bool t) { return run_lane_loss(c, s, t, true, "lane_fail_replay"); }},
      {"lane_loss", [](Checks& c, uint64_t s, bool t) { return run_lane_loss(c, s, t, false, "lane_loss"); }},
      {"lane_corrupt", [](Checks& c, uint64_t s, bool t) { return test_lane_corrupt(c, s, t, false); }},
      {"limit_zero", [](Checks& c, uint64_t s, bool t) { return test_limit_zero(c, s, t, false); }},
      {"limit_zero_renak_off", [](Checks& c, uint64_t s, bool t) { return test_limit_zero(c, s, t, true); }},
      {"lane_corrupt_stall", [](Checks& c, uint64_t s, bool t) { return test_lane_corrupt(c, s, t, true); }},
      {"stall_lane_both", [](Checks& c, uint64_t s, bool t) { return test_lane_stall(c, s, t, true, false); }},
      {"stall_lane_idle", [](Checks& c, uint64_t s, bool t) { return test_lane_stall(c, s, t, true, true); }},
      {"stall_lane_short", [](Checks& c, uint64_t s, bool t) { return test_lane_stall(c, s, t, false, false); }},
      {"credit_corrupt", test_credit_corrupt},
      {"training_payload", test_training_payload},
      {"reversal", test_reversal},
      {"rate", test_rate},
      {"rate_rt400", test_rate_rt400},
      {"degrade", test_degrade},
      {"retrain_stored", test_retrain_stored},
      {"fresh_retry_hold", [](Checks& c, uint64_t s, bool t) { return test_fresh_retry(c, s, t, false); }},
      {"fresh_retry_marker", [](Checks& c, uint64_t s, bool t) { return test_fresh_retry(c, s, t, true); }},
      {"first_cycle_core_a", [](Checks& c, uint64_t s, bool t) { return test_first_cycle(c, s, t, 0, true); }},
      {"first_cycle_core_b", [](Checks& c, uint64_t s, bool t) { return test_first_cycle(c, s, t, 1, true); }},
      {"first_cycle_lane_a", [](Checks& c, uint64_t s, bool t) { return test_first_cycle(c, s, t, 0, false); }},
      {"first_cycle_lane_b", [](Checks& c, uint64_t s, bool t) { return test_first_cycle(c, s, t, 1, false); }},
      {"lost_flit_run", test_lost_flit_run},
      {"credit_start", test_credit_start},
      {"empty_tlast", test_empty_tlast},
      {"nak_train_lost", [](Checks& c, uint64_t s, bool t) { return test_nak_train_lost(c, s, t, false); }},
      {"nak_train_copies_lost", [](Checks& c, uint64_t s, bool t) { return test_nak_train_lost(c, s, t, true); }},
      {"configure_race", test_configure_race},
      {"stale_replay_wrap", test_stale_replay_wrap},
      {"ack_behind_resume", test_ack_behind_resume},
      {"lane_loss_sweep", test_lane_loss_sweep},
      {"lane_loss_remask", test_lane_loss_remask},
      {"lost_first_nak", [](Checks& c, uint64_t s, bool t) { return test_recovery(c, s, t, "lost_first_nak"); }},
      {"lost_copy", [](Checks& c, uint64_t s, bool t) { return test_recovery(c, s, t, "lost_copy"); }},
      {"lost_both", [](Checks& c, uint64_t s, bool t) { return test_recovery(c, s, t, "lost_both"); }},
      {"resend_lost_again", [](Checks& c, uint64_t s, bool t) { return test_recovery(c, s, t, "resend_lost_again"); }},
      {"burst_naks_lost", [](Checks& c, uint64_t s, bool t) { return test_recovery(c, s, t, "burst_naks_lost"); }},
      {"burst_naks_lost_overflow", [](Checks& c, uint64_t s, bool t) { return test_recovery(c, s, t, "burst_naks_lost_overflow"); }},
      {"lost_nak_x2", [](Checks& c, uint64_t s, bool t) { return test_recovery(c, s, t, "lost_nak_x2"); }},
      {"lost_nak_x1", [](Checks& c, uint64_t s, bool t) { return test_recovery(c, s, t, "lost_nak_x1"); }},
      {"copy_filtered", [](Checks& c, uint64_t s, bool t) { return test_recovery(c, s, t, "copy_filtered"); }},
      {"renewal_not_filtered", [](Checks& c, uint64_t s, bool t) { return test_recovery(c, s, t, "renewal_not_filtered"); }},
      {"renak_not_filtered", [](Checks& c, uint64_t s, bool t) { return test_recovery(c, s, t, "renak_not_filtered"); }},
      {"width_traffic_x2", [](Checks& c, uint64_t s, bool t) { return test_width(c, s, t, "width_traffic_x2"); }},
      {"width_traffic_x1", [](Checks& c, uint64_t s, bool t) { return test_width(c, s, t, "width_traffic_x1"); }},
      {"width_copy_filtered_x1", [](Checks& c, uint64_t s, bool t) { return test_width(c, s, t, "width_copy_filtered_x1"); }},
      {"width_lost_both_x1", [](Checks& c, uint64_t s, bool t) { return test_width(c, s, t, "width_lost_both_x1"); }},
      {"width_resend_lost_again_x1", [](Checks& c, uint64_t s, bool t) { return test_width(c, s, t, "width_resend_lost_again_x1"); }},
      {"width_renak_x1", [](Checks& c, uint64_t s, bool t) { return test_width(c, s, t, "width_renak_x1"); }},
      {"width_burst_x1", [](Checks& c, uint64_t s, bool t) { return test_width(c, s, t, "width_burst_x1"); }},
      {"width_gbn_x1", [](Checks& c, uint64_t s, bool t) { return test_width(c, s, t, "width_gbn_x1"); }},
      {"regs_top", test_regs_top},
      {"regs_top_down", test_regs_top_down},
      {"regs_top_skew", test_regs_top_skew},
      {"regs_top_lanes", test_regs_top_lanes},
      {"regs_top_renak", test_regs_top_renak},
      {"regs_top_reorder", test_regs_top_reorder},
      {"restart_drop_credit", test_restart_drop_credit},
      {"truncate_presented", test_truncate_presented},
      {"restart_rebase_held", test_restart_rebase_held},
      {"hold_across_retrain", test_hold_across_retrain},
      {"null_word_wait", test_null_word_wait},
      {"long_message", test_long_message},
      {"truncate_race", test_truncate_race},
      {"restart_drop_whole", test_restart_drop_whole},
      {"restart_credit_lost", test_restart_credit_lost},
      {"double_restart", test_double_restart},
      {"regs_top_meet", test_regs_top_meet},
      {"regs_top_merge", test_regs_top_merge},
      {"disable_in_lock", test_disable_in_lock},
      {"disable_in_configure", test_disable_in_configure},
      {"disable_in_configure_ready", test_disable_in_configure_ready},
      {"reset_ack_withheld", test_reset_ack_withheld},
      {"partner_retrain_idle", test_partner_retrain_idle},
      {"partner_retrain_unacked", test_partner_retrain_unacked},
      {"partner_retrain_bad_flits", test_partner_retrain_bad_flits},
      {"phy_reset_core_reset", test_phy_reset_core_reset},
      {"phy_reset_timing", test_phy_reset_timing},
      {"reset_train_detect_fast", [](Checks& c, uint64_t s, bool t) { return test_reset_train(c, s, t, "reset_train_detect_fast"); }},
      {"reset_train_detect_fast_t0", [](Checks& c, uint64_t s, bool t) { return test_reset_train(c, s, t, "reset_train_detect_fast_t0"); }},
      {"reset_train_detect_slow", [](Checks& c, uint64_t s, bool t) { return test_reset_train(c, s, t, "reset_train_detect_slow"); }},
      {"reset_train_detect_slow_t0", [](Checks& c, uint64_t s, bool t) { return test_reset_train(c, s, t, "reset_train_detect_slow_t0"); }},
      {"reset_train_long", [](Checks& c, uint64_t s, bool t) { return test_reset_train(c, s, t, "reset_train_long"); }},
      {"reset_train_long_t0", [](Checks& c, uint64_t s, bool t) { return test_reset_train(c, s, t, "reset_train_long_t0"); }},
      {"reset_train_enable", [](Checks& c, uint64_t s, bool t) { return test_reset_train(c, s, t, "reset_train_enable"); }},
      {"reset_train_enable_t0", [](Checks& c, uint64_t s, bool t) { return test_reset_train(c, s, t, "reset_train_enable_t0"); }},
      {"reset_train_long_both", [](Checks& c, uint64_t s, bool t) { return test_reset_train(c, s, t, "reset_train_long_both"); }},
      {"reset_train_long_both_t0", [](Checks& c, uint64_t s, bool t) { return test_reset_train(c, s, t, "reset_train_long_both_t0"); }},
      {"reset_train_enable_both", [](Checks& c, uint64_t s, bool t) { return test_reset_train(c, s, t, "reset_train_enable_both"); }},
      {"reset_train_enable_both_t0", [](Checks& c, uint64_t s, bool t) { return test_reset_train(c, s, t, "reset_train_enable_both_t0"); }},
      {"disable_ready_partner", test_disable_ready_partner},
      {"disable_each_step", test_disable_each_step},
      {"lane_locked_left_out", test_lane_locked_left_out},
      {"regs_top_control", test_regs_top_control},
      {"regs_audit_apb", test_regs_audit_apb},
      {"regs_audit_enable", test_regs_audit_enable},
      {"regs_audit_config", test_regs_audit_config},
      {"regs_audit_resets", test_regs_audit_resets},
      {"regs_audit_reset_request", test_regs_audit_reset_request},
      {"regs_audit_lowered", test_regs_audit_lowered},
      {"regs_audit_lane_down", test_regs_audit_lane_down},
      {"rx_fec_limits", test_rx_fec_limits},
      {"rx_seq_window", test_rx_seq_window},
      {"rx_port_stall", test_rx_port_stall},
      {"rx_reorder_edge", test_rx_reorder_edge},
      {"rx_latency_phases", test_rx_latency_phases},
      {"tx_credit_edge", test_tx_credit_edge},
      {"tx_channel_block", test_tx_channel_block},
      {"credit_loop", test_credit_loop},
      {"tx_held_slot", test_tx_held_slot},
      {"tx_credit_vc_range", test_tx_credit_vc_range},
      {"lanes_audit_stripe", test_lanes_audit_stripe},
      {"lanes_audit_skew", test_lanes_audit_skew},
      {"lanes_audit_skew_change", test_lanes_audit_skew_change},
      {"lanes_audit_causes", [](Checks& c, uint64_t s, bool t) { return test_lanes_audit_causes(c, s, t, false); }},
      {"lanes_audit_causes_x1", [](Checks& c, uint64_t s, bool t) { return test_lanes_audit_causes(c, s, t, true); }},
      {"lanes_audit_skew_between", test_lanes_audit_skew_between},
      {"lanes_audit_gap", test_lanes_audit_gap},
      {"lanes_audit_cap", test_lanes_audit_cap},
      {"lanes_audit_step_events", test_lanes_audit_step_events},
      {"lanes_audit_outside", test_lanes_audit_outside},
      {"lanes_audit_slow_ack", test_lanes_audit_slow_ack},
      {"lanes_audit_cause_race", test_lanes_audit_cause_race},
      {"mix", test_mix},
      {"replay_limit_zero", [](Checks& c, uint64_t s, bool t) { return test_replay_limit_zero(c, s, t, false); }},
      {"replay_limit_zero_renak_off", [](Checks& c, uint64_t s, bool t) { return test_replay_limit_zero(c, s, t, true); }},
      {"limit_resume_resend", [](Checks& c, uint64_t s, bool t) { return test_limit_resume(c, s, t, {"limit_resume_resend", 1, false, false}); }},
      {"limit_resume_resend_twice", [](Checks& c, uint64_t s, bool t) { return test_limit_resume(c, s, t, {"limit_resume_resend_twice", 2, false, false}); }},
      {"limit_resume_nak", [](Checks& c, uint64_t s, bool t) { return test_limit_resume(c, s, t, {"limit_resume_nak", 0, false, false}); }},
      {"limit_resume_renak_b", [](Checks& c, uint64_t s, bool t) { return test_limit_resume(c, s, t, {"limit_resume_renak_b", 1, true, false}); }},
      {"limit_resume_nak_renak_b", [](Checks& c, uint64_t s, bool t) { return test_limit_resume(c, s, t, {"limit_resume_nak_renak_b", 0, true, false}); }},
      {"limit_resume_nak_partner", [](Checks& c, uint64_t s, bool t) { return test_limit_resume(c, s, t, {"limit_resume_nak_partner", 0, false, false, true}); }},
      {"limit_resume_renak_a", [](Checks& c, uint64_t s, bool t) { return test_limit_resume(c, s, t, {"limit_resume_renak_a", 1, false, false, false, true}); }},
      {"limit_resume_both", [](Checks& c, uint64_t s, bool t) { return test_limit_resume(c, s, t, {"limit_resume_both", 1, false, true}); }},
      {"limit_probe", [](Checks& c, uint64_t s, bool t) { return test_limit_probe(c, s, t, {"limit_probe", false, 32}); }},
      {"limit_probe_long_ab", [](Checks& c, uint64_t s, bool t) { return test_limit_probe(c, s, t, {"limit_probe_long_ab", false, 32, 60, 20}); }},
      {"limit_probe_long_ba", [](Checks& c, uint64_t s, bool t) { return test_limit_probe(c, s, t, {"limit_probe_long_ba", false, 32, 20, 60}); }},
      {"limit_probe_both", [](Checks& c, uint64_t s, bool t) { return test_limit_probe(c, s, t, {"limit_probe_both", true, 32}); }},
      {"limit_probe_ready", [](Checks& c, uint64_t s, bool t) { return test_limit_probe(c, s, t, {"limit_probe_ready", false, 0, 0, 0, true}); }},
      {"null_words_flit", [](Checks& c, uint64_t s, bool t) { return test_null_words(c, s, t, NullWords::kFlit); }},
      {"null_words_open", [](Checks& c, uint64_t s, bool t) { return test_null_words(c, s, t, NullWords::kOpen); }},
      {"null_words_idle", [](Checks& c, uint64_t s, bool t) { return test_null_words(c, s, t, NullWords::kIdle); }},
  };
  return tests;
}

}  // namespace
}  // namespace tb

int main(int argc, char** argv) {
  const char* name = nullptr;
  uint64_t seed = 1;
  bool trace = false;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--trace"))
      trace = true;
    else if (!std::strcmp(argv[i], "--list")) {
      for (const auto& test : tb::registry()) std::printf("%s\n", test.name);
      return 0;
    } else if (!name)
      name = argv[i];
    else
      seed = std::strtoull(argv[i], nullptr, 0);
  }
  if (!name) {
    std::fprintf(stderr, "usage: %s <test> [seed] [--trace] | --list\n", argv[0]);
    return 2;
  }

  const tb::TestEntry* entry = nullptr;
  for (const auto& test : tb::registry())
    if (name == std::string(test.name)) entry = &test;
  tb::Checks checks;
  if (!entry) {
    checks.check(false, "test", std::string("no test named ") + name);
  } else {
    std::printf("test %s, seed %llu\n", name, (unsigned long long)seed);
    try {
      if (entry->run(checks, seed, trace) != 0) checks.check(false, name, "stopped early");
    } catch (const tb::TestAbort& abort) {
      checks.check(false, name, abort.what());
    }
  }
  std::printf("%d passed, %d failed\n", checks.passed(), checks.failed());
  return checks.failed() == 0 && checks.passed() > 0 ? 0 : 1;
}
