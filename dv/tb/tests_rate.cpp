// Flit rate, slot fill and replay drain at the build's full width

#include <algorithm>
#include <array>
#include <cstdio>
#include <vector>

#include "case_tests.h"
#include "cll_regs.h"
#include "loop_probe.h"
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

// Longest time we allow from an ack reaching a sender's receive port to a flit
// decided on it leaving the transmit port. The queue between the flit mux and
// the PHY holds at most the flit's own lane words and TX_LOOP_WORDS more on each
// lane (8 words, 32 ns, at x4). The receive path to the sequencer and the
// transmit path up to the flit mux have no bound in the specification, so each
// gets the 12 core cycles of the clean receive latency target.
uint64_t allowance_bound_ps(int width) {
  int loop_words = kLanes == 2 ? 8 : 6;
  int flit_words = cll_ref::kSegments / std::max(width, 1);
  return uint64_t(flit_words + loop_words) * kLanePeriod + 2 * 12 * kCorePeriod;
}

struct RateFigures {
  uint64_t flit_times = 0;     // whole flit times in the window, from its length
  uint64_t flits = 0;          // flits that began at the transmit port in the window
  uint64_t eligible = 0;       // flit times with credit and the window open, plus empty ones
  uint64_t eligible_new = 0;   // of those, new data flits
  uint64_t window_bound = 0;   // other flits sent with the window full at the allowance
  uint64_t credit_bound = 0;   // other flits sent with a credit stall within the allowance
  uint64_t unknown = 0;        // no ack or no new flit seen yet
  uint64_t new_when_full = 0;  // new data flits sent with the window full at the allowance
};

// Each sender's view at its own PHY ports: the newest new data number at its
// transmit port against the newest ack that reached its receive port. Numbers
// and acks are kept as running totals so the window needs no modulo.
class SenderView {
 public:
  explicit SenderView(LinkPair& pair) : pair_(pair) {
    pair_.flit_observer = [this](const FlitInfo& info, bool corrupted, uint64_t received) {
      on_flit(info, corrupted, received);
    };
  }
  ~SenderView() { pair_.flit_observer = nullptr; }

  void start(uint64_t time) { start_ = time; }
  void stop(uint64_t time) { stop_ = time; }
  void stall_sample(int side, uint64_t time, uint32_t count) { stalls_[side].push_back({time, count}); }

  // Unacknowledged flits at a flit's first word, with the ack taken the given time earlier
  int64_t outstanding(int side, size_t index, uint64_t lag) const {
    const Slot& slot = slots_[side][index];
    uint64_t time = slot.time > lag ? slot.time - lag : 0;
    const auto& arrivals = acks_[side];
    auto after = std::upper_bound(arrivals.begin(), arrivals.end(), std::make_pair(time, INT64_MAX));
    if (after == arrivals.begin() || slot.newest < 0) return -1;
    return slot.newest - std::prev(after)->second;
  }

  int64_t peak(int side) const {
    int64_t most = 0;
    for (size_t i = 0; i < slots_[side].size(); i++) most = std::max(most, outstanding(side, i, 0));
    return most;
  }

  // Time from the ack that opened the window for a flit to that flit's first
  // word at the transmit port, shortest and longest, over new data flits or
  // over the others. Flits whose window opened before the first ack seen are
  // left out.
  std::pair<uint64_t, uint64_t> ack_to_issue(int side, bool new_flits) const {
    std::pair<uint64_t, uint64_t> range = {UINT64_MAX, 0};
    const auto& arrivals = acks_[side];
    for (const Slot& slot : slots_[side]) {
      if (slot.is_new != new_flits || slot.newest < 0) continue;
      int64_t needed = slot.newest - kReplayDepth[side] + 1;
      auto opened = std::lower_bound(arrivals.begin(), arrivals.end(), needed,
                                     [](const std::pair<uint64_t, int64_t>& arrival, int64_t value) {
                                       return arrival.second < value;
                                     });
      if (opened == arrivals.begin() || opened == arrivals.end()) continue;
      uint64_t gap = slot.time >= opened->first ? slot.time - opened->first : 0;
      range.first = std::min(range.first, gap);
      range.second = std::max(range.second, gap);
    }
    return range;
  }

  // A new data flit shows that its window had room and its channel had credit
  // when it was decided, so it is an eligible flit time that passes. Any other
  // flit is excused when the window was full or credit stalled at the allowance
  // before it, and is otherwise a bubble against the guarantee.
  RateFigures figures(int side, uint64_t allowance) const {
    RateFigures result;
    result.flit_times = (stop_ - start_) / flit_time_ps(pair_.monitor[side].width());
    for (size_t i = 0; i < slots_[side].size(); i++) {
      const Slot& slot = slots_[side][i];
      result.flits++;
      int64_t count = outstanding(side, i, allowance);
      bool known = count >= 0;
      bool full = known && count >= kReplayDepth[side];
      if (slot.is_new) {
        result.eligible++;
        result.eligible_new++;
        if (full) result.new_when_full++;
        if (!known) result.unknown++;
        continue;
      }
      if (!known) {
        result.unknown++;
      } else if (full) {
        result.window_bound++;
      } else if (credit_stalled(side, slot.time > allowance ? slot.time - allowance : 0, allowance)) {
        result.credit_bound++;
      } else {
        result.eligible++;
      }
    }
    // A flit time with no flit at all counts against the guarantee
    if (result.flit_times > result.flits) result.eligible += result.flit_times - result.flits;
    return result;
  }

  // Least credit a side had on each channel through the window, in slots, by
  // the credit rules from the partner's credit fields and the slots taken at
  // the side's own slave ports. -1 where no credit field arrived.
  std::array<int, kChannels> least_credit(int side) const {
    std::array<int, kChannels> least;
    least.fill(-1);
    std::vector<CreditField> fields = credits_[side];
    std::stable_sort(fields.begin(), fields.end(),
                     [](const CreditField& a, const CreditField& b) { return a.time < b.time; });
    int limit[kChannels];
    bool known[kChannels] = {};
    size_t next = 0;
    for (const Taken& taken : taken_[side]) {
      for (; next < fields.size() && fields[next].time <= taken.time; next++) {
        limit[fields[next].vc] = int(4 * fields[next].credit);
        known[fields[next].vc] = true;
      }
      for (int vc = 0; vc < kChannels; vc++) {
        if (!known[vc]) continue;
        int available = int((uint64_t(limit[vc]) - taken.slots[vc]) & 1023);
        if (least[vc] < 0 || available < least[vc]) least[vc] = available;
      }
    }
    return least;
  }

 private:
  struct Slot {
    uint64_t time;   // first word at the transmit port
    int64_t newest;  // newest new data number sent before it, or -1
    bool is_new;
  };

  // Any change of the stall counter between two reads overlapping the allowance
  // before the decision. No read after the decision counts as a stall too.
  bool credit_stalled(int side, uint64_t decision, uint64_t allowance) const {
    const auto& samples = stalls_[side];
    if (samples.empty() || samples.back().first < decision) return true;
    uint64_t from = decision > allowance ? decision - allowance : 0;
    auto first = std::lower_bound(samples.begin(), samples.end(), std::make_pair(from, uint32_t(0)));
    for (size_t i = std::max<size_t>(size_t(first - samples.begin()), 1); i < samples.size(); i++) {
      if (samples[i - 1].first > decision) break;
      if (samples[i].second != samples[i - 1].second) return true;
    }
    return false;
  }

  static void advance(int64_t* total, int* last, uint16_t value) {
    if (*last < 0) {
      *total = value;
    } else {
      int ahead = cll_ref::seq_diff(value, uint16_t(*last));
      if (ahead < cll_ref::kSeqHalf) *total += ahead;
    }
    *last = value;
  }

  void on_flit(const FlitInfo& info, bool corrupted, uint64_t received) {
    int side = info.side;
    if (info.first_time >= start_ && info.first_time < stop_)
      slots_[side].push_back({info.first_time, last_seq_[side] >= 0 ? seq_total_[side] : -1, info.is_new});
    if (info.is_new) advance(&seq_total_[side], &last_seq_[side], info.lcw.seq);

    // Slots taken at both sides' slave ports so far
    uint64_t now = pair_.now();
    if (now >= start_ && now < stop_)
      for (int taker = 0; taker < kSides; taker++) {
        Taken taken{now, {}};
        for (int vc = 0; vc < kChannels; vc++) taken.slots[vc] = pair_.source[taker][vc].accepted_slots;
        taken_[taker].push_back(taken);
      }

    // The partner takes the ack in this flit when its last word arrives. The
    // first ack is placed on the partner's number line, which lies within half
    // the sequence space of it.
    if (corrupted) return;
    int partner = 1 - side;
    if (info.lcw.credit_vc < kChannels) credits_[partner].push_back({received, info.lcw.credit_vc, info.lcw.credit});
    if (last_ack_[partner] < 0 && last_seq_[partner] >= 0) {
      int behind = cll_ref::seq_diff(uint16_t(last_seq_[partner]), info.lcw.ack);
      ack_total_[partner] = seq_total_[partner] - (behind < cll_ref::kSeqHalf ? behind : behind - 1024);
      last_ack_[partner] = info.lcw.ack;
    } else if (last_ack_[partner] >= 0) {
      advance(&ack_total_[partner], &last_ack_[partner], info.lcw.ack);
    } else {
      return;
    }
    acks_[partner].push_back({received, ack_total_[partner]});
  }

  struct Taken {
    uint64_t time;
    std::array<uint64_t, kChannels> slots;
  };
  struct CreditField {
    uint64_t time;  // last word at the receive port
    int vc;
    unsigned credit;
  };

  LinkPair& pair_;
  uint64_t start_ = UINT64_MAX, stop_ = UINT64_MAX;
  std::vector<Taken> taken_[kSides];
  std::vector<CreditField> credits_[kSides];  // by receiving side
  int64_t seq_total_[kSides] = {}, ack_total_[kSides] = {};
  int last_seq_[kSides] = {-1, -1}, last_ack_[kSides] = {-1, -1};
  std::vector<std::pair<uint64_t, int64_t>> acks_[kSides];  // by receiving side, arrival and running ack
  std::vector<std::pair<uint64_t, uint32_t>> stalls_[kSides];
  std::vector<Slot> slots_[kSides];
};

// Reads both sides' credit stall counters at once
bool read_stalls(LinkPair& pair, uint32_t count[kSides]) {
  if (!regs::kKnown) return false;
  ApbOp ops[kSides];
  for (int side = 0; side < kSides; side++) {
    ops[side].address = regs::counter(CLL_CNT_TX_CREDIT_STALLS);
    pair.apb[side].submit(&ops[side]);
  }
  bool done = pair.run_until([&ops] { return ops[0].done && ops[1].done; }, 2000);
  for (int side = 0; side < kSides; side++) {
    if (!ops[side].done) pair.apb[side].drop();
    count[side] = ops[side].rdata;
  }
  return done && !ops[0].error && !ops[1].error;
}

// New data flits and slots at both senders over a window. A flit time counts
// for the guarantee only when the sender had credit and its window was open
// when it decided the flit. Every new data flit is such a flit time. For any
// other flit we date the decision by the sender's shortest time from an ack
// opening the window to the new data flit it let out, plus a cycle of each
// clock, and never by more than the bound above. With one channel the credit
// of that channel alone may bind, and then the guarantee does not apply.
void rate_window(LinkPair& pair, Checks& checks, const std::string& name, uint64_t window, bool expect_full,
                 bool credit_may_bind) {
  SenderView view(pair);
  pair.run_cycles(4000);

  // Credit stall counters read back to back through the window, with a margin
  // of the longest allowance either side
  uint64_t margin_cycles = allowance_bound_ps(1) / kCorePeriod + 4;
  uint32_t count[kSides] = {}, stalls_before[kSides] = {}, stalls[kSides] = {};
  bool readable = true;
  auto sample_until = [&](uint64_t cycle) {
    while (readable && pair.core_cycles(0) < cycle) {
      readable = read_stalls(pair, count);
      for (int side = 0; side < kSides; side++) view.stall_sample(side, pair.now(), count[side]);
    }
  };
  sample_until(pair.core_cycles(0) + margin_cycles);
  for (int side = 0; side < kSides; side++) stalls_before[side] = count[side];
  pair.monitor[0].start_window();
  pair.monitor[1].start_window();
  uint64_t accepted[kSides] = {};
  for (int side = 0; side < kSides; side++)
    for (int vc = 0; vc < kChannels; vc++) accepted[side] += pair.source[side][vc].accepted_beats;
  uint64_t start = pair.now();
  uint64_t start_cycles = pair.core_cycles(0);
  view.start(start);
  sample_until(start_cycles + window);
  uint64_t stop = pair.now();
  uint64_t cycles = pair.core_cycles(0) - start_cycles;
  view.stop(stop);
  uint64_t new_data[kSides] = {}, slots[kSides] = {};
  for (int side = 0; side < kSides; side++) {
    new_data[side] = pair.monitor[side].window_new_data;
    slots[side] = pair.monitor[side].window_slots;
    stalls[side] = count[side] - stalls_before[side];
  }
  sample_until(pair.core_cycles(0) + margin_cycles);
  checks.check(readable, "credit stall counters " + name, "TX_CREDIT_STALLS read on both sides through the window");

  for (int side = 0; side < kSides; side++) {
    const WireMonitor& monitor = pair.monitor[side];
    uint64_t flit = flit_time_ps(monitor.width());
    uint64_t bound = allowance_bound_ps(monitor.width());
    auto issued = view.ack_to_issue(side, true), held = view.ack_to_issue(side, false);
    // The ack crosses from the lane clock to the core clock and the flit goes
    // back, so the sender's own delay varies by a cycle of each
    uint64_t allowance =
        issued.first == UINT64_MAX ? bound : std::min(bound, issued.first + kCorePeriod + kLanePeriod);
    RateFigures figures = view.figures(side, allowance);
    RateFigures at_zero = view.figures(side, 0), at_bound = view.figures(side, bound);
    double flit_times = double(stop - start) / double(flit);
    uint64_t words = 0;
    for (int vc = 0; vc < kChannels; vc++) words += pair.source[side][vc].accepted_beats;
    words -= accepted[side];
    double fill = new_data[side] ? 100.0 * double(slots[side]) / (14.0 * double(new_data[side])) : 0.0;
    double rate = 100.0 * double(new_data[side]) / flit_times;
    double eligible_rate =
        figures.eligible ? 100.0 * double(figures.eligible_new) / double(figures.eligible) : 0.0;
    std::string direction = side ? " B->A" : " A->B";
    char text[900];
    std::snprintf(text, sizeof(text),
                  "x%d: %llu new data flits in %.0f flit times (%.2f%%), slot fill %.2f%%, %.3f words a core "
                  "cycle accepted, %u port cycles waiting for credit, at most %lld flits unacknowledged at the "
                  "sender's ports",
                  monitor.width(), (unsigned long long)new_data[side], flit_times, rate, fill,
                  double(words) / double(cycles), stalls[side], (long long)view.peak(side));
    checks.note("MEASURED rate " + name + direction + ": " + text);
    std::string credit_text = "least credit in slots at the sender through the window, from the partner's credit "
                              "fields and the slots taken at its ports:";
    auto least = view.least_credit(side);
    for (int vc = 0; vc < kChannels; vc++)
      credit_text += " ch" + std::to_string(vc) + " " + (least[vc] < 0 ? std::string("none") : std::to_string(least[vc]));
    checks.note("MEASURED credit " + name + direction + ": " + credit_text);
    auto range_text = [](const std::pair<uint64_t, uint64_t>& range) {
      if (range.first == UINT64_MAX) return std::string("none");
      char figure[64];
      std::snprintf(figure, sizeof(figure), "%.1f to %.1f ns", double(range.first) / 1000.0,
                    double(range.second) / 1000.0);
      return std::string(figure);
    };
    std::snprintf(text, sizeof(text),
                  "x%d: %llu of %llu eligible flit times carry a new data flit (%.2f%%), allowance %.1f ns "
                  "(bound %.1f ns); of %llu other flits %llu had the window full and %llu a credit stall near "
                  "(window full for %llu with no allowance and %llu at the bound), %llu flits before any ack; "
                  "window opened %s before a new data flit and %s before an idle or replayed one",
                  monitor.width(), (unsigned long long)figures.eligible_new, (unsigned long long)figures.eligible,
                  eligible_rate, double(allowance) / 1000.0, double(bound) / 1000.0,
                  (unsigned long long)(figures.flits - figures.eligible_new),
                  (unsigned long long)figures.window_bound, (unsigned long long)figures.credit_bound,
                  (unsigned long long)at_zero.window_bound, (unsigned long long)at_bound.window_bound,
                  (unsigned long long)figures.unknown,
                  range_text(issued).c_str(), range_text(held).c_str());
    // A sender cannot know of an ack before it arrives, so no new data flit
    // may leave beyond the window even with no allowance
    checks.check(at_zero.unknown == 0 && at_zero.new_when_full == 0, "window kept " + name + direction,
                 std::to_string(at_zero.new_when_full) + " new data flits sent with " +
                     std::to_string(kReplayDepth[side]) + " unacknowledged at the sender's ports, " +
                     std::to_string(at_zero.unknown) + " flits before any ack");
    if (!expect_full) {
      checks.note("MEASURED eligible rate " + name + direction + ": " + text);
    } else if (credit_may_bind && stalls[side] > 0) {
      checks.note("MEASURED eligible rate " + name + direction +
                  ", credit bound, so flit rate and fill are not checked: " + text);
    } else {
      checks.check(figures.eligible >= 1000 && eligible_rate >= 99.0, "flit rate " + name + direction, text);
    }
    if (expect_full && !(credit_may_bind && stalls[side] > 0))
      checks.check(new_data[side] > 1000 && fill >= 97.0, "fill " + name + direction,
                   "slot fill " + std::to_string(fill) + "% over " + std::to_string(new_data[side]) +
                       " new data flits");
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

// Every channel backlogged over the specification's 400 ns round trip. The
// channel delays come from runs of this test's first 8,000 cycles of traffic,
// as in goodput, and the full run must still find 400 to 408 ns.
namespace {

bool rate_round_trip_run(Checks& checks, uint64_t seed, bool trace, const uint64_t delay_ps[kSides],
                         uint64_t prefix_cycles, double* least_round_trip) {
  PairOptions setup = options(seed, trace && !prefix_cycles, "rate_rt400");
  for (int side = 0; side < kSides; side++) setup.channel_delay_ps[side] = delay_ps[side];
  LinkPair pair(checks, setup);
  if (!bring_up(pair, "training")) return false;
  backlog(pair, (1u << kChannels) - 1);
  if (prefix_cycles) {
    pair.run_cycles(prefix_cycles);
    *least_round_trip = double(pair.rtt_min);
    return pair.rtt_samples > 0;
  }

  for (int side = 0; side < kSides; side++)
    checks.check(pair.monitor[side].width() == kLanes, "width " + side_name(side),
                 "wire x" + std::to_string(pair.monitor[side].width()));
  rate_window(pair, checks, "all channels, 400 ns round trip", 20000, true, false);
  pair.drain(300000);
  pair.finish();

  char text[200];
  std::snprintf(text, sizeof(text),
                "rate_rt400 round trip: min %.3f ns, max %.3f ns (least required 400 to 408 ns), channel delay "
                "A->B %.3f ns, B->A %.3f ns",
                double(pair.rtt_min) / 1000, double(pair.rtt_max) / 1000, double(delay_ps[0]) / 1000,
                double(delay_ps[1]) / 1000);
  checks.note(std::string("MEASURED ") + text);
  checks.check(pair.rtt_samples > 0 && pair.rtt_min >= 400000 && pair.rtt_min <= 408000, "round trip", text);
  *least_round_trip = double(pair.rtt_min);
  return true;
}

}  // namespace

int test_rate_rt400(Checks& checks, uint64_t seed, bool trace) {
  checks.note("MAX_LANES " + std::to_string(kLanes) + ", flit time " + std::to_string(flit_time_ps(kLanes) / 1000) +
              " ns at full width");
  auto measure = [seed](const uint64_t delay_ps[kSides], double* round_trip) {
    Checks scratch;
    return rate_round_trip_run(scratch, seed, false, delay_ps, 8000, round_trip);
  };
  const uint64_t start_ps[kSides] = {35 * kLanePeriod, 35 * kLanePeriod};
  RoundTripSetting setting = calibrate_round_trip(checks, start_ps, measure);
  char text[200];
  std::snprintf(text, sizeof(text), "channel delay A->B %.3f ns, B->A %.3f ns, least round trip %.3f ns after %d runs",
                double(setting.delay_ps[0]) / 1000, double(setting.delay_ps[1]) / 1000, setting.round_trip_ns,
                setting.runs);
  if (!checks.check(setting.found, "round trip calibration", text)) return 1;
  double least = 0;
  return rate_round_trip_run(checks, seed, trace, setting.delay_ps, 0, &least) ? 0 : 1;
}

}  // namespace tb
