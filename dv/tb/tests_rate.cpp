// Flit rate, slot fill and replay drain at the build's full width

#include <algorithm>
#include <cstdio>

#include "case_tests.h"
#include "cll_regs.h"
#include "register_map.h"

namespace tb {
namespace {

using namespace cases;

void backlog(LinkPair& pair, unsigned channel_mask) {
  for (int side = 0; side < kSides; side++)
    for (int vc = 0; vc < kChannels; vc++) {
      SourceConfig& config = pair.source[side][vc].config;
      config = SourceConfig();
      config.enabled = (channel_mask >> vc) & 1;
    }
  pair.set_ready_prob(1.0);
}

// New data flits and slots at both senders over a window, against the flit time of the width
// With one channel the credit of that channel alone may bind, and then the guarantee does not apply
void rate_window(LinkPair& pair, Checks& checks, const std::string& name, uint64_t window, bool expect_full,
                 bool credit_may_bind) {
  pair.run_cycles(4000);
  pair.monitor[0].start_window();
  pair.monitor[1].start_window();
  uint64_t accepted[kSides] = {};
  for (int side = 0; side < kSides; side++)
    for (int vc = 0; vc < kChannels; vc++) accepted[side] += pair.source[side][vc].accepted_beats;
  uint32_t stalls_before[kSides] = {};
  for (int side = 0; side < kSides; side++) read_count(pair, side, CLL_CNT_TX_CREDIT_STALLS, &stalls_before[side]);

  // Unacknowledged flits of each sender, from its new numbers and the partner's acks on the wire
  int newest[kSides] = {-1, -1}, acked[kSides] = {-1, -1}, peak[kSides] = {};
  pair.corrupt_hook = [&](const FlitInfo& info) {
    int side = info.side;
    if (info.is_new) newest[side] = info.lcw.seq;
    acked[1 - side] = info.lcw.ack;
    for (int s = 0; s < kSides; s++)
      if (newest[s] >= 0 && acked[s] >= 0) {
        int outstanding = cll_ref::seq_diff(uint16_t(newest[s]), uint16_t(acked[s]));
        if (outstanding < cll_ref::kSeqHalf) peak[s] = std::max(peak[s], outstanding);
      }
    return false;
  };
  uint64_t start = pair.now();
  uint64_t start_cycles = pair.core_cycles(0);
  pair.run_cycles(window);
  uint64_t cycles = pair.core_cycles(0) - start_cycles;
  pair.corrupt_hook = nullptr;
  uint32_t stalls[kSides] = {};
  for (int side = 0; side < kSides; side++) {
    read_count(pair, side, CLL_CNT_TX_CREDIT_STALLS, &stalls[side]);
    stalls[side] -= stalls_before[side];
  }

  for (int side = 0; side < kSides; side++) {
    const WireMonitor& monitor = pair.monitor[side];
    double flit_times = double(pair.now() - start) / double(flit_time_ps(monitor.width()));
    uint64_t words = 0;
    for (int vc = 0; vc < kChannels; vc++) words += pair.source[side][vc].accepted_beats;
    words -= accepted[side];
    double fill = monitor.window_new_data
                      ? 100.0 * double(monitor.window_slots) / (14.0 * double(monitor.window_new_data))
                      : 0.0;
    double rate = 100.0 * double(monitor.window_new_data) / flit_times;
    char text[320];
    std::snprintf(text, sizeof(text),
                  "x%d: %llu new data flits in %.0f flit times (%.2f%%), slot fill %.2f%%, %.3f words a core "
                  "cycle accepted, %u port cycles waiting for credit, at most %d flits unacknowledged",
                  monitor.width(), (unsigned long long)monitor.window_new_data, flit_times, rate, fill,
                  double(words) / double(cycles), stalls[side], peak[side]);
    std::string direction = side ? " B->A" : " A->B";
    if (expect_full && credit_may_bind && stalls[side] > 0) {
      checks.note("MEASURED rate " + name + direction + ", credit bound, so flit rate and fill are not checked: " +
                  text);
    } else if (expect_full) {
      checks.check(monitor.window_new_data > 1000 && rate >= 99.0, "flit rate " + name + direction, text);
      checks.check(monitor.window_new_data > 1000 && fill >= 97.0, "fill " + name + direction, text);
    } else {
      checks.note("MEASURED rate " + name + direction + ": " + text);
    }
  }
}

// One new data flit from A lost, so B stores what follows it in the reorder RAM and releases
// the whole run when the replay arrives. The run must leave no slower than flits arrive.
void replay_drain(LinkPair& pair, Checks& checks, const std::string& name) {
  int target = -1;
  int stored = 0;
  bool replayed = false;
  uint64_t first_release = 0, last_release = 0;
  pair.corrupt_hook = [&](const FlitInfo& info) {
    if (info.side == 0) {
      if (!info.lcw.is_data) return false;
      if (target < 0 && info.is_new) {
        target = info.lcw.seq;
        return true;
      }
      if (target >= 0 && !replayed) {
        if (info.lcw.seq == target)
          replayed = true;
        else if (info.is_new)
          stored++;
      }
      return false;
    }
    if (!replayed) return false;
    int ahead = cll_ref::seq_diff(info.lcw.ack, uint16_t(target));
    if (ahead >= cll_ref::kSeqHalf) return false;
    if (!first_release) first_release = info.time;
    if (!last_release && ahead >= stored) last_release = info.time;
    return false;
  };
  bool done = pair.run_until([&] { return last_release != 0; }, 40000);
  pair.corrupt_hook = nullptr;

  uint64_t flit = flit_time_ps(pair.monitor[0].width());
  uint64_t drain = last_release - first_release;
  char text[240];
  std::snprintf(text, sizeof(text),
                "flit %d lost, %d later flits stored at B before its replay, ack from %d to %d in %.1f ns "
                "(%.2f flit times for %d flits)",
                target, stored, target, target + stored, double(drain) / 1000.0,
                double(drain) / double(flit), stored);
  checks.check(done && stored >= 32, "replay drain " + name, text);
  // Released at least as fast as they arrive, with two flit times for sampling the ack on B's wire
  checks.check(done && drain <= uint64_t(stored + 2) * flit, "release rate " + name, text);
}

}  // namespace

int test_rate(Checks& checks, uint64_t seed, bool trace) {
  std::string name = "rate";
  checks.note("MAX_LANES " + std::to_string(kLanes) + ", flit time " + std::to_string(flit_time_ps(kLanes) / 1000) +
              " ns at full width");
  PairOptions setup = options(seed, trace, name);
  LinkPair pair(checks, setup);
  if (!bring_up(pair, "training")) return 1;
  for (int side = 0; side < kSides; side++) {
    Status status = read_status(pair, side);
    checks.check(pair.monitor[side].width() == kLanes && status.valid && status.width == unsigned(kLanes),
                 "width " + side_name(side),
                 "wire x" + std::to_string(pair.monitor[side].width()) + ", " + describe(status));
  }

  // Channel 0 alone. Its port carries 4 slots a core cycle, which covers the line
  // only when a flit time holds at least 14 slots' worth of cycles.
  backlog(pair, 1u);
  bool port_covers_line = 4.0 * double(flit_time_ps(kLanes)) / double(kCorePeriod) >= 14.0;
  if (!port_covers_line)
    checks.note("one channel cannot fill x" + std::to_string(kLanes) +
                ": its port gives 4 slots a core cycle against 14 slots a flit time, so its rate is measured only");
  rate_window(pair, checks, "ch0 alone", 20000, port_covers_line, true);
  replay_drain(pair, checks, "ch0 alone");
  pair.run_cycles(3000);

  // Every channel
  backlog(pair, (1u << kChannels) - 1);
  rate_window(pair, checks, "all channels", 20000, true, false);
  replay_drain(pair, checks, "all channels");

  pair.drain(300000);
  for (int side = 0; side < kSides; side++) {
    uint32_t overflows = 0, reorder = 0, protocol = 0;
    bool readable = read_count(pair, side, CLL_CNT_RX_BUFFER_OVERFLOWS, &overflows) &&
                    read_count(pair, side, CLL_CNT_RX_REORDER_OVERFLOWS, &reorder) &&
                    read_count(pair, side, CLL_CNT_TX_PROTOCOL_ERRORS, &protocol);
    checks.check(readable && overflows == 0 && reorder == 0 && protocol == 0, "counters " + side_name(side),
                 "channel buffer overflows " + std::to_string(overflows) + ", reorder overflows " +
                     std::to_string(reorder) + ", transmit protocol errors " + std::to_string(protocol) +
                     ", all expected 0");
  }
  pair.finish();
  return 0;
}

}  // namespace tb
