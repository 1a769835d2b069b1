// Lane resets and link enable toggles that take a fast PHY through detect early

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "case_tests.h"
#include "cll_regs.h"
#include "register_map.h"

namespace tb {
namespace {

using namespace cases;

constexpr int kA = 0;

// From the end of the stimulus to both ends sending flits at full width. A
// training with no timed-out step is made of retrain waits of 24 cycles, PHY
// handshakes of a few dozen lane cycles, the FIFO restart of 22 core edges and
// a few channel round trips of about 120 core cycles, at each end in turn, which
// stays well under 3,000 core cycles. A step that times out at the default
// TRAIN_TIMEOUT takes 100,000, so 10,000 tells the two apart.
constexpr uint64_t kBackBound = 10000;

// After a miss, how much longer we watch before reporting where the link stands
constexpr uint64_t kAfterMiss = 60000;

constexpr uint64_t kTrafficCycles = 1200;

// Link pairs given up on a miss before the sweep stops
constexpr int kMaxMisses = 3;

std::string text_of(const char* format, ...) __attribute__((format(printf, 1, 2)));
std::string text_of(const char* format, ...) {
  char text[800];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  return text;
}

double ns(uint64_t ps) { return double(ps) / 1000.0; }

enum class Route { kDetectReset, kLongReset, kEnableToggle };

struct Point {
  int ack_delay = 6;        // lane cycles from the request to the acknowledge, both ends
  int lock_delay = 20;      // lane cycles from the acknowledge dropping to lock
  int start = 0;            // lane edges after A's first request, or core edges after a lane edge
  int length = 2;           // lane reset, in lane cycles
  bool core_phase = false;  // reset edges follow a core edge of A rather than a lane edge
  bool both = false;        // B gets the same lane reset or writes in the same cycle
};

std::string describe(Route route, const Point& point) {
  std::string text = text_of("ack %d, lock %d", point.ack_delay, point.lock_delay);
  if (route == Route::kDetectReset)
    text += text_of(", reset %d lane edges after the first request for %d lane cycles", point.start, point.length);
  else if (route == Route::kLongReset)
    text += text_of(", reset in active for %d lane cycles", point.length);
  else
    text += text_of(", writes %d core edges after a lane edge", point.start);
  if (route != Route::kEnableToggle) text += point.core_phase ? ", core edge phase" : ", lane edge phase";
  if (point.both) text += ", both ends";
  return text;
}

struct Events {
  uint32_t retrains = 0, failures = 0, down = 0, degrades = 0;
  bool valid = false;
};

Events read_events(LinkPair& pair, int side) {
  Events events;
  events.valid = read_count(pair, side, CLL_CNT_LT_RETRAINS, &events.retrains) &&
                 read_count(pair, side, CLL_CNT_LT_TRAIN_FAILURES, &events.failures) &&
                 read_count(pair, side, CLL_CNT_LT_LINK_DOWN, &events.down) &&
                 read_count(pair, side, CLL_CNT_LT_DEGRADES, &events.degrades);
  return events;
}

// Training words at both transmit ports: type changes with their times, and
// the TS_LOCK indices of each lane of A after the stimulus
class WordWatch {
 public:
  void attach(LinkPair& pair) {
    for (int side = 0; side < kSides; side++)
      pair.channel[side].word_hook = [this, side](int lane, const LaneWord& word, uint64_t now) {
        see(side, lane, word, now);
        return false;
      };
  }

  void start_round() {
    lines.clear();
    for (int side = 0; side < kSides; side++) {
      last_type_[side] = -1;
      for (int lane = 0; lane < kLanes; lane++) last_index_[side][lane] = -1;
    }
    start_lock();
  }

  // TS_LOCK records count from here
  void start_lock() {
    for (int side = 0; side < kSides; side++) {
      first_lock_time_[side] = 0;
      for (int lane = 0; lane < kLanes; lane++) {
        first_lock_[side][lane] = -1;
        gaps_[side][lane] = 0;
      }
    }
  }

  std::string lock_indices(int side) const {
    std::string text;
    for (int lane = 0; lane < kLanes; lane++)
      text += text_of("%slane %d first %d, %d gaps", lane ? "; " : "", lane, first_lock_[side][lane],
                      gaps_[side][lane]);
    return text;
  }

  // Lowest and highest first TS_LOCK index over the lanes of a side, -1 for none
  int first_lock_low(int side) const {
    int low = -1;
    for (int lane = 0; lane < kLanes; lane++)
      if (first_lock_[side][lane] >= 0 && (low < 0 || first_lock_[side][lane] < low)) low = first_lock_[side][lane];
    return low;
  }
  int first_lock_high(int side) const { return *std::max_element(first_lock_[side], first_lock_[side] + kLanes); }
  uint64_t first_lock_time(int side) const { return first_lock_time_[side]; }

  std::vector<std::string> lines;

 private:
  void see(int side, int lane, const LaneWord& word, uint64_t now) {
    cll_ref::TsWord ts;
    if (!cll_ref::ts_parse(word.data(), &ts)) {
      last_index_[side][lane] = -1;
      if (last_type_[side] != 0 && lane == 0) {
        last_type_[side] = 0;
        add(text_of("%.1f ns %s lane 0 sends flit words", ns(now), side_name(side).c_str()));
      }
      return;
    }
    if (ts.type == 1) {
      if (first_lock_[side][lane] < 0) first_lock_[side][lane] = ts.index;
      if (!first_lock_time_[side]) first_lock_time_[side] = now;
      if (last_index_[side][lane] >= 0 && ts.index != uint16_t(last_index_[side][lane] + 1)) gaps_[side][lane]++;
    }
    last_index_[side][lane] = ts.index;
    if (ts.type != last_type_[side]) {
      static const char* types[] = {"?", "TS_LOCK", "TS_CONFIG", "TS_START"};
      last_type_[side] = ts.type;
      add(text_of("%.1f ns %s lane %d sends %s index %u, flags 0x%x, width %u", ns(now), side_name(side).c_str(),
                  lane, types[ts.type < 4 ? ts.type : 0], ts.index, ts.flags, ts.width));
    }
  }

  void add(const std::string& line) {
    if (lines.size() < 40) lines.push_back(line);
  }

  int last_type_[kSides] = {-1, -1};
  uint64_t first_lock_time_[kSides] = {};
  int first_lock_[kSides][kLanes] = {};
  int last_index_[kSides][kLanes] = {};
  int gaps_[kSides][kLanes] = {};
};

struct Sweep {
  LinkPair* pair = nullptr;
  WordWatch* watch = nullptr;
  Checks* checks = nullptr;
  uint64_t worst_back = 0;
  std::string worst_point;
  uint64_t rounds = 0, request_checks = 0, request_faults = 0;
  std::string first_request_fault;

  // A's first TS_LOCK after the stimulus, its spread of indices over the lanes and its delay
  uint64_t spread_rounds = 0;
  int widest_spread = 0;
  uint64_t earliest_lock = UINT64_MAX, latest_lock = 0;

  // STATUS of A first showing lock or later, in core edges after the end of the stimulus
  uint64_t lock_edges_min = UINT64_MAX, early_lock_rounds = 0;

  // Lane cycles from STATUS showing lock to A's first TS_LOCK at the port
  uint64_t widest_hold = 0;
};

// phy_rst_req_o must be low at every lane edge while the lane reset is
// asserted and for the two edges of its synchronizer after it ends
void check_requests_low(Sweep& sweep, int side, const std::string& when) {
  sweep.request_checks++;
  unsigned high = 0;
  for (int lane = 0; lane < kLanes; lane++)
    if (sweep.pair->phy_request(side, lane)) high |= 1u << lane;
  if (!high) return;
  if (!sweep.request_faults++)
    sweep.first_request_fault = text_of("%s phy_rst_req_o 0x%02x at %.1f ns, %s", side_name(side).c_str(), high,
                                        ns(sweep.pair->now()), when.c_str());
}

void set_phy(LinkPair& pair, const Point& point) {
  for (auto& per_side : pair.phy)
    for (auto& lane : per_side) {
      lane.ack_delay = point.ack_delay;
      lane.lock_delay = point.lock_delay;
    }
}

// Lane reset of A, and of B with it when asked, for at least length lane
// cycles, with both edges placed just after an edge of the chosen clock of A.
// B's lane clock has its own phase, so B's requests are checked only while
// the reset is asserted, and the two edges after it ends are A's alone.
void lane_reset(Sweep& sweep, const Point& point, uint64_t* start, uint64_t* end) {
  LinkPair& pair = *sweep.pair;
  int sides = point.both ? 2 : 1;
  auto phase_edge = [&] {
    if (point.core_phase)
      pair.step_to_core_edge(kA);
    else
      pair.step_to_lane_edge(kA);
  };
  auto check_low = [&](const std::string& when) {
    for (int side = 0; side < sides; side++) check_requests_low(sweep, side, when);
  };

  phase_edge();
  for (int side = 0; side < sides; side++) pair.set_lane_reset(side, true);
  *start = pair.now();
  pair.step_to_lane_edge(kA);
  while (pair.now() < *start + uint64_t(point.length) * kLanePeriod) {
    check_low("lane reset asserted");
    phase_edge();
  }
  check_low("lane reset asserted");
  for (int side = 0; side < sides; side++) pair.set_lane_reset(side, false);
  *end = pair.now();
  for (int edge = 0; edge < 2; edge++) {
    pair.step_to_lane_edge(kA);
    check_requests_low(sweep, kA, text_of("lane edge %d after the reset ended", edge + 1));
  }
}

// One stimulus, then both ends back at full width with no failed step, then traffic
bool round(Sweep& sweep, Route route, const Point& point) {
  LinkPair& pair = *sweep.pair;
  Checks& checks = *sweep.checks;
  std::string label = describe(route, point);
  sweep.rounds++;

  Events before[kSides] = {read_events(pair, 0), read_events(pair, 1)};
  uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
  set_phy(pair, point);
  sweep.watch->start_round();
  uint64_t stimulus = pair.now(), reset_start = 0, reset_end = 0;
  std::string timeline;

  if (route == Route::kDetectReset) {
    bool requested = write_reg(pair, kA, CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_RETRAIN_MASK, 0x1);
    auto any_request = [&] {
      for (int lane = 0; lane < kLanes; lane++)
        if (pair.phy_request(kA, lane)) return true;
      return false;
    };
    bool detect = requested && pair.run_until(any_request, 2000);
    if (!checks.check(detect, "detect reached (" + label + ")",
                      detect ? "" : "no phy_rst_req_o at A within 2,000 cycles of CONTROL.RETRAIN"))
      return false;
    uint64_t request_time = pair.now();
    for (int edge = 0; edge < point.start; edge++) pair.step_to_lane_edge(kA);
    lane_reset(sweep, point, &reset_start, &reset_end);
    timeline = text_of("first request %.1f ns, lane reset %.1f to %.1f ns", ns(request_time), ns(reset_start),
                       ns(reset_end));
    stimulus = reset_end;
  } else if (route == Route::kLongReset) {
    lane_reset(sweep, point, &reset_start, &reset_end);
    timeline = text_of("lane reset in active %.1f to %.1f ns", ns(reset_start), ns(reset_end));
    stimulus = reset_end;
  } else {
    pair.step_to_lane_edge(kA);
    for (int edge = 0; edge < point.start; edge++) pair.step_to_core_edge(kA);
    int sides = point.both ? 2 : 1;
    ApbOp clear[kSides], set[kSides];
    for (int side = 0; side < sides; side++) {
      clear[side].address = set[side].address = CLL_REG_CONTROL;
      clear[side].write = set[side].write = true;
      clear[side].wdata = 0;
      set[side].wdata = CLL_CONTROL_LINK_ENABLE_MASK;
      pair.apb[side].submit(&clear[side]);
      pair.apb[side].submit(&set[side]);
    }
    uint64_t issued = pair.now();
    bool done = pair.run_until([&] { return set[0].done && (sides == 1 || set[1].done); }, 100);
    uint64_t cycles = (pair.now() - issued) / kCorePeriod;
    bool ok = done && cycles <= 6;
    for (int side = 0; side < sides; side++) {
      if (!set[side].done) pair.apb[side].drop();
      ok = ok && !clear[side].error && !set[side].error;
    }
    if (!checks.check(ok, "back-to-back writes (" + label + ")",
                      text_of("%s in %llu core cycles, PSLVERR %d %d", done ? "done" : "not done",
                              (unsigned long long)cycles, clear[0].error, set[0].error)))
      return false;
    timeline = text_of("LINK_ENABLE cleared and set by %.1f ns", ns(pair.now()));
    stimulus = pair.now();
  }

  sweep.watch->start_lock();

  // Back at full width
  auto back = [&] {
    for (int side = 0; side < kSides; side++)
      if (pair.monitor[side].trainings <= trainings[side] || !pair.monitor[side].in_flits() ||
          pair.monitor[side].width() != kLanes || pair.monitor[side].session_flits < 16)
        return false;
    return true;
  };
  // STATUS of A read back to back until it shows lock after a state before
  // lock, to place the entry to lock against the FIFO restart bound of 22 core
  // edges. A read returns the state of its setup phase, so the time is late by
  // up to three cycles.
  ApbOp poll;
  bool polling = true, polled = false, before_lock = false;
  uint64_t lock_seen = 0;
  auto poll_status = [&] {
    if (!polling) return;
    if (polled && !poll.done) return;
    if (polled) {
      unsigned state = (poll.rdata & CLL_STATUS_STATE_MASK) >> CLL_STATUS_STATE_SHIFT;
      bool training = state >= CLL_STATE_LOCK && state <= CLL_STATE_ACTIVE;
      if (!poll.error && !training) before_lock = true;
      if (!poll.error && training && before_lock) {
        lock_seen = pair.now();
        polling = false;
        return;
      }
    }
    poll = ApbOp();
    poll.address = CLL_REG_STATUS;
    pair.apb[kA].submit(&poll);
    polled = true;
  };
  bool up = pair.run_until(
      [&] {
        poll_status();
        return back() && !polling;
      },
      kBackBound);
  if (polling && polled && !poll.done) {
    pair.run_until([&] { return poll.done; }, 50);
    if (!poll.done) pair.apb[kA].drop();
  }
  if (lock_seen) {
    uint64_t edges = (lock_seen - stimulus) / kCorePeriod;
    sweep.lock_edges_min = std::min(sweep.lock_edges_min, edges);
    if (edges <= 22) sweep.early_lock_rounds++;
  }
  uint64_t took = (pair.now() - stimulus) / kCorePeriod;
  if (up && took > sweep.worst_back) {
    sweep.worst_back = took;
    sweep.worst_point = label;
  }

  Events after[kSides] = {read_events(pair, 0), read_events(pair, 1)};
  bool quiet = true;
  std::string events;
  for (int side = 0; side < kSides; side++) {
    quiet = quiet && after[side].valid && before[side].valid && after[side].failures == before[side].failures &&
            after[side].down == before[side].down && after[side].degrades == before[side].degrades;
    events += text_of("%s%s retrains +%u, failures +%u, down +%u, degrades +%u", side ? "; " : "",
                      side_name(side).c_str(), after[side].retrains - before[side].retrains,
                      after[side].failures - before[side].failures, after[side].down - before[side].down,
                      after[side].degrades - before[side].degrades);
  }

  bool ok = checks.check(up, "back at x" + std::to_string(kLanes) + " (" + label + ")",
                         text_of("%llu core cycles after the stimulus (bound %llu)", (unsigned long long)took,
                                 (unsigned long long)kBackBound)) &&
            checks.check(quiet, "no failed step (" + label + ")", events);
  if (!ok) {
    checks.note(timeline);
    checks.note("A's TS_LOCK indices after the stimulus: " + sweep.watch->lock_indices(kA));
    for (const auto& line : sweep.watch->lines) checks.note(line);
    for (int side = 0; side < kSides; side++)
      checks.note(text_of("%s at the bound: %s, %llu trainings since the stimulus, %s", side_name(side).c_str(),
                          describe(read_status(pair, side)).c_str(),
                          (unsigned long long)(pair.monitor[side].trainings - trainings[side]),
                          pair.monitor[side].in_flits() ? "sending flits" : "sending training words or nothing"));
    bool later = pair.run_until(back, kAfterMiss);
    for (int side = 0; side < kSides; side++)
      checks.note(text_of("%s %s: %s", side_name(side).c_str(),
                          later ? text_of("back %llu core cycles after the stimulus", (unsigned long long)((pair.now() - stimulus) / kCorePeriod)).c_str()
                                : text_of("%llu core cycles after the bound", (unsigned long long)kAfterMiss).c_str(),
                          describe(read_status(pair, side)).c_str()));
    return false;
  }

  int low = sweep.watch->first_lock_low(kA), high = sweep.watch->first_lock_high(kA);
  if (high > low) sweep.spread_rounds++;
  sweep.widest_spread = std::max(sweep.widest_spread, high - low);
  uint64_t lock_time = sweep.watch->first_lock_time(kA);
  if (lock_time) {
    sweep.earliest_lock = std::min(sweep.earliest_lock, lock_time - stimulus);
    sweep.latest_lock = std::max(sweep.latest_lock, lock_time - stimulus);
  }
  if (lock_seen && lock_time > lock_seen)
    sweep.widest_hold = std::max(sweep.widest_hold, (lock_time - lock_seen) / kLanePeriod);
  // CLL_ROUND_LOG set in the environment prints every round
  if (std::getenv("CLL_ROUND_LOG"))
    checks.note(text_of("%s: A's STATUS lock %lld core edges and first TS_LOCK %.1f ns after the stimulus, "
                        "indices %s; back in %llu core cycles",
                        label.c_str(), lock_seen ? (long long)((lock_seen - stimulus) / kCorePeriod) : -1LL,
                        ns(lock_time - stimulus), sweep.watch->lock_indices(kA).c_str(), (unsigned long long)took));

  pair.run_cycles(kTrafficCycles);
  return true;
}

std::vector<Point> points_of(Route route, int part, bool both) {
  std::vector<Point> points;
  if (route == Route::kDetectReset) {
    // The reset start runs from the first request to past the lane coming up
    const int acks[2][2] = {{1, 2}, {3, 8}};
    const int locks[] = {1, 3, 20};
    const int lengths[] = {2, 3, 5};
    for (int ack : acks[part])
      for (int lock : locks) {
        int last = ack + lock + 10;
        int step = lock > 8 ? 3 : 1;
        for (int start = 0; start <= last; start += step) {
          Point point;
          point.ack_delay = ack;
          point.lock_delay = lock;
          point.start = start;
          point.length = lengths[(start / step) % 3];
          point.core_phase = (start / step / 3) % 2;
          points.push_back(point);
        }
      }
  } else if (route == Route::kLongReset) {
    // 24 core cycles are 16.7 lane cycles
    const int lengths[] = {2, 8, 17, 18, 20, 24, 32, 48};
    for (int ack : {1, 2, 3, 8})
      for (int lock : {1, 3})
        for (int index = 0; index < 8; index++) {
          Point point;
          point.ack_delay = ack;
          point.lock_delay = lock;
          point.length = lengths[index];
          point.core_phase = (index + ack) % 2;
          points.push_back(point);
        }
  } else {
    for (int ack : {1, 2, 3, 8})
      for (int lock : {1, 3, 20})
        for (int start = 0; start < 4; start++) {
          Point point;
          point.ack_delay = ack;
          point.lock_delay = lock;
          point.start = start;
          points.push_back(point);
        }
  }
  for (auto& point : points) point.both = both;
  return points;
}

int run_sweep(Checks& checks, uint64_t seed, bool trace, const std::string& name, Route route, int part,
              bool both, bool timeout_off) {
  std::vector<Point> points = points_of(route, part, both);
  checks.note(text_of("%zu points, TRAIN_TIMEOUT %s at both ends", points.size(), timeout_off ? "0" : "100000"));
  size_t next = 0;
  int misses = 0;
  Sweep sweep;
  sweep.checks = &checks;
  uint64_t pairs = 0;

  while (next < points.size() && misses < kMaxMisses) {
    LinkPair pair(checks, options(seed + pairs, trace, name));
    pairs++;
    WordWatch watch;
    watch.attach(pair);
    sweep.pair = &pair;
    sweep.watch = &watch;
    try {
      if (!bring_up(pair, "training")) return 1;
      if (timeout_off) {
        bool written = write_reg(pair, 0, CLL_REG_TRAIN_TIMEOUT, 0) && write_reg(pair, 1, CLL_REG_TRAIN_TIMEOUT, 0);
        if (!checks.check(written, "TRAIN_TIMEOUT 0", "written at both ends")) return 1;
      }
      traffic(pair, 0.8, 0.9);
      pair.run_cycles(2000);

      bool missed = false;
      checks.quiet_passes = true;
      for (; next < points.size(); next++) {
        if (!round(sweep, route, points[next])) {
          missed = true;
          misses++;
          next++;
          break;
        }
      }
      checks.quiet_passes = false;
      if (missed) {
        checks.note("this pair is left without the drain, and the sweep goes on with a new pair");
        continue;
      }
      pair.drain(200000);
      pair.finish();
    } catch (const TestAbort& abort) {
      checks.quiet_passes = false;
      checks.check(false, "run (" + describe(route, points[std::min(next, points.size() - 1)]) + ")", abort.what());
      misses++;
      next++;
    }
  }
  checks.quiet_passes = false;

  checks.check(next >= points.size(), "sweep",
               text_of("%llu of %zu points run over %llu link pairs, %d missed", (unsigned long long)sweep.rounds,
                       points.size(), (unsigned long long)pairs, misses));
  if (route != Route::kEnableToggle)
    checks.check(sweep.request_checks > 0 && sweep.request_faults == 0, "phy_rst_req_o in lane reset",
                 sweep.request_faults
                     ? sweep.first_request_fault + text_of(", %llu of %llu lane edges",
                                                           (unsigned long long)sweep.request_faults,
                                                           (unsigned long long)sweep.request_checks)
                     : text_of("low at all %llu lane edges checked", (unsigned long long)sweep.request_checks));
  checks.note(text_of("slowest return %llu core cycles (%s)", (unsigned long long)sweep.worst_back,
                      sweep.worst_point.c_str()));
  checks.note(text_of("STATUS of A showed lock %llu core edges after the end of the stimulus at the earliest, and "
                      "within 22 edges in %llu of %llu rounds, and A's first TS_LOCK reached the port up to %llu "
                      "lane cycles after STATUS showed lock",
                      (unsigned long long)(sweep.lock_edges_min == UINT64_MAX ? 0 : sweep.lock_edges_min),
                      (unsigned long long)sweep.early_lock_rounds, (unsigned long long)sweep.rounds,
                      (unsigned long long)sweep.widest_hold));
  checks.note(text_of("A's first TS_LOCK after the stimulus: %.1f to %.1f ns later, lanes starting on different "
                      "indices in %llu rounds (widest spread %d)",
                      sweep.earliest_lock == UINT64_MAX ? 0.0 : ns(sweep.earliest_lock), ns(sweep.latest_lock),
                      (unsigned long long)sweep.spread_rounds, sweep.widest_spread));
  return 0;
}

}  // namespace

int test_reset_train(Checks& checks, uint64_t seed, bool trace, const std::string& name) {
  bool timeout_off = name.size() > 3 && name.compare(name.size() - 3, 3, "_t0") == 0;
  std::string base = timeout_off ? name.substr(0, name.size() - 3) : name;
  bool both = base.size() > 5 && base.compare(base.size() - 5, 5, "_both") == 0;
  if (both) base = base.substr(0, base.size() - 5);
  if (base == "reset_train_detect_fast")
    return run_sweep(checks, seed, trace, name, Route::kDetectReset, 0, both, timeout_off);
  if (base == "reset_train_detect_slow")
    return run_sweep(checks, seed, trace, name, Route::kDetectReset, 1, both, timeout_off);
  if (base == "reset_train_long") return run_sweep(checks, seed, trace, name, Route::kLongReset, 0, both, timeout_off);
  if (base == "reset_train_enable")
    return run_sweep(checks, seed, trace, name, Route::kEnableToggle, 0, both, timeout_off);
  checks.check(false, name, "no such case");
  return 1;
}

}  // namespace tb
