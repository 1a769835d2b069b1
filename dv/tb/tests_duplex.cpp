// Full-duplex load: goodput, fill, round trip and receive latency in each direction

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>

#include "case_tests.h"
#include "loop_probe.h"
#include "register_map.h"

namespace tb {

void flit_log(LinkPair& pair, bool wanted);
void no_retrain(LinkPair& pair, Checks& checks, const std::string& name);

namespace {

using namespace cases;

const char* direction_name(int sender) { return sender ? "B->A" : "A->B"; }

void measured(const std::string& text) {
  std::printf("MEASURED %s\n", text.c_str());
  std::fflush(stdout);
}

// Backlog on every channel both ways, 16 to 256-byte messages, sinks always ready
void backlog_both(LinkPair& pair) {
  for (int side = 0; side < kSides; side++)
    for (int vc = 0; vc < kChannels; vc++) {
      SourceConfig& config = pair.source[side][vc].config;
      config = SourceConfig();
      config.enabled = true;
    }
  pair.set_ready_prob(1.0);
}

// Round trip of each side's new data flits, taken the way the harness takes
// A's: from the flit's last lane word at its own transmit port to the last
// lane word of the partner flit that acks it, plus the shortest lane delay of
// the return direction.
class RoundTrips {
 public:
  explicit RoundTrips(LinkPair& pair) : pair_(pair) {}

  void observe(const FlitInfo& info) {
    int sender = info.side, partner = 1 - sender;
    if (info.is_new) {
      sent_valid_[sender][info.lcw.seq] = true;
      sent_time_[sender][info.lcw.seq] = info.time;
    }
    if (pair_.monitor[partner].restart_pending) return;

    uint16_t ack = info.lcw.ack;
    const Channel& back = pair_.channel[sender];
    uint64_t delay = *std::min_element(back.delay, back.delay + kLanes);
    if (cll_ref::seq_diff(ack, last_ack_[partner]) >= cll_ref::kSeqHalf) return;
    for (uint16_t seq = cll_ref::seq_add(last_ack_[partner], 1); seq != cll_ref::seq_add(ack, 1);
         seq = cll_ref::seq_add(seq, 1)) {
      if (!sent_valid_[partner][seq]) continue;
      sent_valid_[partner][seq] = false;
      uint64_t trip = info.time + delay - sent_time_[partner][seq];
      least[partner] = std::min(least[partner], trip);
      most[partner] = std::max(most[partner], trip);
      samples[partner]++;
    }
    last_ack_[partner] = ack;
  }

  // By the side whose flits are acked
  uint64_t least[kSides] = {UINT64_MAX, UINT64_MAX};
  uint64_t most[kSides] = {};
  uint64_t samples[kSides] = {};

 private:
  LinkPair& pair_;
  bool sent_valid_[kSides][cll_ref::kSeqSpace] = {};
  uint64_t sent_time_[kSides][cll_ref::kSeqSpace] = {};
  uint16_t last_ack_[kSides] = {cll_ref::kSeqSpace - 1, cll_ref::kSeqSpace - 1};
};

struct DuplexRun {
  // By sender
  uint64_t slots[kSides] = {};  // delivered at the partner's master ports
  uint64_t corrupted[kSides] = {}, flits[kSides] = {};
  uint64_t new_data[kSides] = {}, new_slots[kSides] = {};
  uint64_t least_round_trip[kSides] = {UINT64_MAX, UINT64_MAX};
};

// With prefix_cycles set, the run stops that long after the traffic starts
// and only measures the round trips. Both runs draw the same random numbers,
// so the prefix is the start of the full run.
bool duplex_run(Checks& checks, uint64_t seed, bool trace, double share, const uint64_t delay_ps[kSides],
                uint64_t prefix_cycles, DuplexRun* result) {
  const std::string name = share > 0 ? "errored run" : "error-free run";
  PairOptions setup = options(seed, trace && !prefix_cycles, share > 0 ? "duplex_errors" : "duplex_clean");
  for (int side = 0; side < kSides; side++) setup.channel_delay_ps[side] = delay_ps[side];
  LinkPair pair(checks, setup);
  LoopProbe probe(pair);
  RoundTrips trips(pair);
  auto probe_flit = pair.flit_observer;
  pair.flit_observer = [&](const FlitInfo& info, bool corrupted, uint64_t received) {
    probe_flit(info, corrupted, received);
    trips.observe(info);
  };
  flit_log(pair, !prefix_cycles);
  if (!bring_up(pair, "training, " + name)) return false;

  backlog_both(pair);
  for (auto& direction : pair.channel) {
    direction.errors.flit_share = share;
    direction.errors.flit_burst_min = 1;
    direction.errors.flit_burst_max = 8;
  }
  if (prefix_cycles) {
    pair.run_cycles(prefix_cycles);
    pair.flit_observer = nullptr;
    for (int side = 0; side < kSides; side++) result->least_round_trip[side] = trips.least[side];
    return trips.samples[0] > 0 && trips.samples[1] > 0;
  }

  pair.run_cycles(5000);
  probe.clear_figures();
  uint64_t slots_before[kSides], corrupted_before[kSides], flits_before[kSides];
  for (int sender = 0; sender < kSides; sender++) {
    slots_before[sender] = pair.delivered_slots[1 - sender];
    corrupted_before[sender] = pair.corrupted[sender];
    flits_before[sender] = pair.sent_flits[sender];
    pair.monitor[sender].start_window();
  }
  pair.run_cycles(60000);
  for (int sender = 0; sender < kSides; sender++) {
    result->slots[sender] = pair.delivered_slots[1 - sender] - slots_before[sender];
    result->corrupted[sender] = pair.corrupted[sender] - corrupted_before[sender];
    result->flits[sender] = pair.sent_flits[sender] - flits_before[sender];
    result->new_data[sender] = pair.monitor[sender].window_new_data;
    result->new_slots[sender] = pair.monitor[sender].window_slots;
  }
  for (auto& direction : pair.channel) direction.errors = ErrorConfig();
  pair.drain(300000);
  pair.flit_observer = nullptr;
  probe.finish();
  probe.report(checks, "duplex " + name, share > 0);
  no_retrain(pair, checks, "duplex " + name);
  pair.finish();

  // Both directions carry a full load, so each side's own round trip must be
  // at least the specification's 400 ns. The shorter one is held to 400 to
  // 408 ns as in goodput, and the longer one can only make its loop harder.
  char text[320];
  for (int side = 0; side < kSides; side++) {
    result->least_round_trip[side] = trips.least[side];
    std::snprintf(text, sizeof(text),
                  "duplex %s round trip %s->%s->%s: min %.3f ns, max %.3f ns over %llu flits, channel delay "
                  "A->B %.3f ns, B->A %.3f ns",
                  name.c_str(), side ? "B" : "A", side ? "A" : "B", side ? "B" : "A",
                  double(trips.least[side]) / 1000, double(trips.most[side]) / 1000,
                  (unsigned long long)trips.samples[side], double(delay_ps[0]) / 1000, double(delay_ps[1]) / 1000);
    measured(text);
    checks.check(trips.samples[side] > 0 && trips.least[side] >= 400000,
                 std::string("round trip at ") + side_name(side), text);
  }
  uint64_t shorter = std::min(trips.least[0], trips.least[1]);
  std::snprintf(text, sizeof(text), "shorter least round trip %.3f ns (required 400 to 408 ns)",
                double(shorter) / 1000);
  checks.check(shorter >= 400000 && shorter <= 408000, "shorter round trip", text);
  std::snprintf(text, sizeof(text), "A's least round trip %.3f ns here and %.3f ns in the harness",
                double(trips.least[0]) / 1000, double(pair.rtt_min) / 1000);
  checks.check(pair.rtt_samples > 0 && trips.least[0] == pair.rtt_min, "round trip probe", text);
  return true;
}

// Channel delays of both runs that put the shorter of the two least round
// trips of the error-free run at 401 to 406 ns. A side's round trip follows
// the delay of the direction that brings its acks back one for one, and the
// other delay only in flit-time steps, so each step after the first moves the
// return delay of the shorter side.
RoundTripSetting duplex_delays(Checks& checks, uint64_t seed, const uint64_t start_ps[kSides]) {
  constexpr double kTarget = 402000, kLow = 401000, kHigh = 406000;
  constexpr int kMaxRuns = 8;
  RoundTripSetting setting;
  uint64_t delay[kSides] = {start_ps[0], start_ps[1]};
  while (setting.runs < kMaxRuns) {
    Checks scratch;
    scratch.quiet_passes = true;
    DuplexRun run;
    bool ok = duplex_run(scratch, seed, false, 0.0, delay, 8000, &run);
    setting.runs++;
    int shorter = run.least_round_trip[1] < run.least_round_trip[0] ? 1 : 0;
    double round_trip = double(run.least_round_trip[shorter]);
    char text[200];
    std::snprintf(text, sizeof(text),
                  "calibration: delay A->B %.3f ns, B->A %.3f ns, %s A %.3f ns, B %.3f ns", double(delay[0]) / 1000,
                  double(delay[1]) / 1000, ok ? "least round trips" : "no link or no ack,",
                  ok ? double(run.least_round_trip[0]) / 1000 : 0.0, ok ? double(run.least_round_trip[1]) / 1000 : 0.0);
    checks.note(text);
    if (!ok) break;
    setting.round_trip_ns = round_trip / 1000;
    if (round_trip >= kLow && round_trip <= kHigh) {
      setting.found = true;
      break;
    }

    double error = kTarget - round_trip;
    if (setting.runs == 1) {
      for (auto& value : delay) value = uint64_t(std::max(double(value) + error / 2, double(kLanePeriod)));
    } else {
      uint64_t& value = delay[1 - shorter];
      value = uint64_t(std::max(double(value) + error, double(kLanePeriod)));
    }
  }
  for (int side = 0; side < kSides; side++) setting.delay_ps[side] = delay[side];

  char text[200];
  std::snprintf(text, sizeof(text),
                "both runs: channel delay A->B %.3f ns, B->A %.3f ns, shorter least round trip %.3f ns after %d "
                "error-free runs",
                double(delay[0]) / 1000, double(delay[1]) / 1000, setting.round_trip_ns, setting.runs);
  checks.check(setting.found, "round trip calibration", text);
  return setting;
}

struct LatencyFigures {
  int worst = 0;
  double mean = 0;
  size_t samples = 0;
  uint64_t unmatched = 0;
  std::string histogram;
};

LatencyFigures latency_window(LinkPair& pair, int side, uint64_t cycles) {
  pair.latencies.clear();
  pair.latency_unmatched = 0;
  pair.latency_side = side;
  pair.measure_latency = true;
  pair.run_cycles(cycles);
  pair.measure_latency = false;

  LatencyFigures figures;
  std::map<int, int> bins;
  double sum = 0;
  for (int value : pair.latencies) {
    figures.worst = std::max(figures.worst, value);
    sum += value;
    bins[value]++;
  }
  figures.samples = pair.latencies.size();
  figures.mean = figures.samples ? sum / double(figures.samples) : 0.0;
  figures.unmatched = pair.latency_unmatched;
  for (const auto& bin : bins) figures.histogram += " " + std::to_string(bin.first) + ":" + std::to_string(bin.second);
  return figures;
}

}  // namespace

// With TB_DEBUG set, every flit of a full run is printed as it leaves: sender,
// times of its first and last lane word and of its arrival (ps), kind, seq,
// ack, NAK (- for none, g for go-back-N) and whether the channel failed it
void flit_log(LinkPair& pair, bool wanted) {
  if (!wanted || !std::getenv("TB_DEBUG")) return;
  auto inner = pair.flit_observer;
  pair.flit_observer = [inner](const FlitInfo& info, bool corrupted, uint64_t received) {
    if (inner) inner(info, corrupted, received);
    const cll_ref::Lcw& lcw = info.lcw;
    const char* kind = info.is_new ? "new" : info.is_replay ? "replay" : lcw.is_data ? "data" : "idle";
    std::string nak = "-";
    if (lcw.nak_seq != lcw.ack) nak = std::to_string(lcw.nak_seq) + (lcw.nak_gbn ? "g" : "");
    std::printf("     flit %s %llu %llu %llu %s %u ack %u nak %s%s\n", info.side ? "B" : "A",
                (unsigned long long)info.first_time, (unsigned long long)info.time, (unsigned long long)received,
                kind, lcw.seq, lcw.ack, nak.c_str(), corrupted ? " failed" : "");
  };
}

// A goodput run must not stop for a training, so no retrain may start in it,
// from the replay limit or any other cause
void no_retrain(LinkPair& pair, Checks& checks, const std::string& name) {
  for (int side = 0; side < kSides; side++) {
    uint32_t limit = 0, retrains = 0;
    bool ok =
        read_count(pair, side, regs::kTxReplayLimit, &limit) && read_count(pair, side, regs::kRetrains, &retrains);
    std::string text = name + ", " + side_name(side) + ": " +
                       (ok ? "TX_REPLAY_LIMIT " + std::to_string(limit) + ", LT_RETRAINS " + std::to_string(retrains)
                           : std::string("counters not readable")) +
                       ", both expected 0";
    checks.check(ok && limit == 0 && retrains == 0, "no retrain", text);
  }
}

int test_duplex_goodput(Checks& checks, uint64_t seed, bool trace) {
  PairOptions shown = options(seed, false, "duplex_goodput");
  for (int side = 0; side < kSides; side++) {
    std::string text = std::string(direction_name(side)) + " lane skew (words):";
    for (int lane = 0; lane < kLanes; lane++) text += " " + std::to_string(shown.skew[side][lane]);
    checks.note(text);
  }

  // 1% of the flits each way, in bursts of 1 to 8 flits
  const double share = 0.01;
  const uint64_t start_ps[kSides] = {35 * kLanePeriod, 35 * kLanePeriod};
  RoundTripSetting setting = duplex_delays(checks, seed, start_ps);
  if (!setting.found) return 1;

  DuplexRun clean, errored;
  if (!duplex_run(checks, seed, trace, 0.0, setting.delay_ps, 0, &clean)) return 1;
  if (!duplex_run(checks, seed, trace, share, setting.delay_ps, 0, &errored)) return 1;

  for (int sender = 0; sender < kSides; sender++) {
    std::string direction = direction_name(sender);
    double ratio = clean.slots[sender] ? 100.0 * double(errored.slots[sender]) / double(clean.slots[sender]) : 0.0;
    double damaged =
        errored.flits[sender] ? 100.0 * double(errored.corrupted[sender]) / double(errored.flits[sender]) : 0.0;
    char text[320];
    std::snprintf(text, sizeof(text),
                  "duplex goodput %s: %.2f%% of error-free (target >= 97%%), %llu vs %llu slots delivered at %s, "
                  "%.2f%% of %s flits uncorrectable",
                  direction.c_str(), ratio, (unsigned long long)errored.slots[sender],
                  (unsigned long long)clean.slots[sender], side_name(1 - sender).c_str(), damaged, direction.c_str());
    measured(text);
    checks.check(damaged >= 0.9 && damaged <= 1.2, "uncorrectable share " + direction, text);
    checks.check(clean.slots[sender] > 0 && ratio >= 97.0, "goodput " + direction, text);

    // Fill is judged on the error-free run, where every new data flit reaches the partner
    double fill = clean.new_data[sender]
                      ? 100.0 * double(clean.new_slots[sender]) / (14.0 * double(clean.new_data[sender]))
                      : 0.0;
    double errored_fill = errored.new_data[sender] ? 100.0 * double(errored.new_slots[sender]) /
                                                         (14.0 * double(errored.new_data[sender]))
                                                   : 0.0;
    std::snprintf(text, sizeof(text),
                  "duplex slot fill %s: %.2f%% (target >= 97%%) over %llu new data flits error-free, %.2f%% over "
                  "%llu with errors",
                  direction.c_str(), fill, (unsigned long long)clean.new_data[sender], errored_fill,
                  (unsigned long long)errored.new_data[sender]);
    measured(text);
    checks.check(clean.new_data[sender] > 1000 && fill >= 97.0, "fill " + direction, text);
  }
  return 0;
}

int test_duplex_latency(Checks& checks, uint64_t seed, bool trace) {
  PairOptions setup = options(seed, trace, "duplex_latency");
  LinkPair pair(checks, setup);
  if (!bring_up(pair, "training")) return 1;
  checks.note("core cycles from the edge that takes a flit's last lane word to the edge that makes the first "
              "word of a message starting in it visible, at the receiving side");

  // Light traffic both ways as in latency, received at A
  pair.set_ready_prob(1.0);
  for (int side = 0; side < kSides; side++)
    for (int vc = 0; vc < kChannels; vc++) {
      SourceConfig& config = pair.source[side][vc].config;
      config = SourceConfig();
      config.enabled = true;
      config.message_gap_max = 120;
    }
  LatencyFigures light = latency_window(pair, 0, 40000);
  char text[240];
  std::snprintf(text, sizeof(text),
                "receive latency at A x%d, light traffic both ways: max %d cycles (target <= 12 at x4), mean %.2f "
                "over %zu flits",
                pair.monitor[1].width(), light.worst, light.mean, light.samples);
  measured(text);
  checks.note("histogram at A, light traffic:" + light.histogram);
  if (kLanes == 4)
    checks.check(light.samples >= 200 && light.worst <= 12, "latency at A", text);
  else
    checks.check(light.samples >= 200, "latency samples at A", text);
  checks.check(light.unmatched == 0, "latency probes at A",
               std::to_string(light.unmatched) + " flits without a receive time");

  // Backlog both ways, received at A and then at B
  backlog_both(pair);
  pair.run_cycles(2000);
  for (int side = 0; side < kSides; side++) {
    LatencyFigures loaded = latency_window(pair, side, 20000);
    std::snprintf(text, sizeof(text),
                  "receive latency at %s x%d, backlog both ways: max %d cycles (target <= 12 at x4), mean %.2f over "
                  "%zu flits",
                  side_name(side).c_str(), pair.monitor[1 - side].width(), loaded.worst, loaded.mean, loaded.samples);
    measured(text);
    checks.note("histogram at " + side_name(side) + ", backlog:" + loaded.histogram);
    std::string name = "latency at " + side_name(side) + " under backlog";
    if (kLanes == 4)
      checks.check(loaded.samples >= 200 && loaded.worst <= 12, name, text);
    else
      checks.check(loaded.samples >= 200, name, text);
    checks.check(loaded.unmatched == 0, "latency probes at " + side_name(side) + " under backlog",
                 std::to_string(loaded.unmatched) + " flits without a receive time");
  }
  pair.drain(200000);
  pair.finish();
  return 0;
}

}  // namespace tb
