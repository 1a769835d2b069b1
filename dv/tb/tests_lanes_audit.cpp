// Lane striping and order, deskew limits, skew between trainings, retrain causes and the width cap

#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <deque>
#include <vector>

#include "case_tests.h"
#include "cll_regs.h"
#include "register_map.h"

namespace tb {
namespace {

using namespace cases;

constexpr uint32_t kStepTimeout = 8000;   // TRAIN_TIMEOUT of these tests, core cycles
constexpr uint64_t kUpCycles = 40000;     // core cycles allowed for one retrain at kStepTimeout
constexpr uint64_t kReactCycles = 128;    // our allowance from a retrain cause to the lanes going quiet
constexpr uint64_t kWarmCycles = 3000;
constexpr int kSkewLimit = 16;            // removed at any clock phase
constexpr int kSkewAlwaysFails = 23;      // one more than the 22 words that may still pass

std::string text_of(const char* format, ...) __attribute__((format(printf, 1, 2)));
std::string text_of(const char* format, ...) {
  char text[700];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  return text;
}

std::string lanes_text(const std::vector<int>& lanes) {
  std::string text;
  for (int lane : lanes) text += (text.empty() ? "" : ",") + std::to_string(lane);
  return "(" + text + ")";
}

double cycles_of(uint64_t ps) { return double(ps) / double(kCorePeriod); }

// Training counters of one side

struct Counts {
  uint32_t retrains = 0, failures = 0, down = 0, lock_losses = 0, degrades = 0, replay_limit = 0;
  bool valid = false;
};

Counts read_counts(LinkPair& pair, int side) {
  Counts counts;
  counts.valid = read_count(pair, side, CLL_CNT_LT_RETRAINS, &counts.retrains) &&
                 read_count(pair, side, CLL_CNT_LT_TRAIN_FAILURES, &counts.failures) &&
                 read_count(pair, side, CLL_CNT_LT_LINK_DOWN, &counts.down) &&
                 read_count(pair, side, CLL_CNT_LT_LOCK_LOSSES, &counts.lock_losses) &&
                 read_count(pair, side, CLL_CNT_LT_DEGRADES, &counts.degrades) &&
                 read_count(pair, side, CLL_CNT_TX_REPLAY_LIMIT, &counts.replay_limit);
  return counts;
}

Counts difference(const Counts& after, const Counts& before) {
  Counts delta;
  delta.valid = after.valid && before.valid;
  delta.retrains = after.retrains - before.retrains;
  delta.failures = after.failures - before.failures;
  delta.down = after.down - before.down;
  delta.lock_losses = after.lock_losses - before.lock_losses;
  delta.degrades = after.degrades - before.degrades;
  delta.replay_limit = after.replay_limit - before.replay_limit;
  return delta;
}

std::string describe(const Counts& delta) {
  return text_of("retrains +%u, training failures +%u, link down +%u, lock losses +%u, degrades +%u, replay limit +%u",
                 delta.retrains, delta.failures, delta.down, delta.lock_losses, delta.degrades, delta.replay_limit);
}

bool request_retrain(LinkPair& pair, int side) {
  return write_reg(pair, side, CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_RETRAIN_MASK, 0x1);
}

bool set_timeout(LinkPair& pair, int side, uint32_t cycles) {
  uint32_t value = 0;
  return write_reg(pair, side, CLL_REG_TRAIN_TIMEOUT, cycles) && read_reg(pair, side, CLL_REG_TRAIN_TIMEOUT, &value) &&
         value == cycles;
}

// Transmit words of both sides, kept by lane cycle. Every flit of a training
// that has an expected lane map is rebuilt here from the striping rule (segment
// s on logical lane s mod W as its word s div W) and the map, and must match the
// flit that the wire monitor found and pass the CRC-64. The lanes outside the
// map must be quiet in each of its columns.
class LaneWatch {
 public:
  LaneWatch(LinkPair& pair, Checks& checks) : pair_(pair), checks_(checks) {
    for (int side = 0; side < kSides; side++) {
      pair.channel[side].word_hook = [this, side](int lane, const LaneWord& word, uint64_t now) {
        return word_seen(side, lane, word, now);
      };
    }
    pair.flit_observer = [this](const FlitInfo& info, bool, uint64_t) { flit_seen(info); };
  }

  ~LaneWatch() {
    for (int side = 0; side < kSides; side++) pair_.channel[side].word_hook = nullptr;
    pair_.flit_observer = nullptr;
  }

  // Flits from the given training count on follow this map
  void expect(int side, const std::vector<int>& tx_map, uint64_t from_training) {
    map_[side] = tx_map;
    from_training_[side] = from_training;
  }

  // Judged flits since the last report, per side, and the first mismatch
  void report(const std::string& label) {
    for (int side = 0; side < kSides; side++) {
      std::string text = text_of("%llu flits rebuilt on lanes %s, %llu mismatched",
                                 (unsigned long long)judged_[side], lanes_text(map_[side]).c_str(),
                                 (unsigned long long)bad_[side]);
      if (bad_[side]) text += "; first: " + first_bad_[side];
      checks_.check(judged_[side] > 0 && bad_[side] == 0, "striping " + label + " " + side_name(side) + " transmit",
                    text);
      judged_[side] = bad_[side] = 0;
      first_bad_[side].clear();
    }
  }

  // Loses the word when it returns true, as a word_hook does
  std::function<bool(int side, int lane, const LaneWord& word, uint64_t now)> loss;
  std::function<void(const FlitInfo&)> on_flit;
  TrainingTrace* training_trace = nullptr;

  // Wire times, ps, by side
  uint64_t last_data_word[kSides] = {};  // last word that is no training word
  uint64_t last_word[kSides] = {};
  uint64_t first_training_after[kSides] = {};  // first training word after arm_training()
  uint8_t first_training_type[kSides] = {};
  uint64_t data_before_training[kSides] = {};  // last_data_word when that training word was seen
  void arm_training(int side) {
    first_training_after[side] = 0;
    data_before_training[side] = 0;
    armed_[side] = true;
  }

 private:
  struct Column {
    uint64_t time = 0;
    unsigned mask = 0;
    std::array<LaneWord, kLanes> words{};
  };

  bool word_seen(int side, int lane, const LaneWord& word, uint64_t now) {
    auto& columns = columns_[side];
    if (columns.empty() || columns.back().time != now) {
      columns.push_back(Column());
      columns.back().time = now;
      if (columns.size() > 64) columns.pop_front();
    }
    columns.back().mask |= 1u << lane;
    columns.back().words[size_t(lane)] = word;

    last_word[side] = now;
    if (training_trace) training_trace->word(side, word, now);
    bool training = cll_ref::ts_parse(word.data(), nullptr);
    if (!training) last_data_word[side] = now;
    if (training && armed_[side]) {
      armed_[side] = false;
      first_training_after[side] = now;
      cll_ref::TsWord ts;
      cll_ref::ts_parse(word.data(), &ts);
      first_training_type[side] = ts.type;
      data_before_training[side] = last_data_word[side];
    }
    return loss ? loss(side, lane, word, now) : false;
  }

  void flit_seen(const FlitInfo& info) {
    if (on_flit) on_flit(info);
    int side = info.side;
    if (map_[side].empty() || pair_.monitor[side].trainings < from_training_[side]) return;
    const int width = int(map_[side].size());
    unsigned mask = 0;
    for (int lane : map_[side]) mask |= 1u << lane;

    std::vector<const Column*> flit_columns;
    for (const Column& column : columns_[side])
      if (column.time >= info.first_time && column.time <= info.time) flit_columns.push_back(&column);
    judged_[side]++;
    std::string fault;
    if (int(flit_columns.size()) * width != cll_ref::kSegments)
      fault = text_of("%zu columns for a flit at x%d", flit_columns.size(), width);
    uint8_t flit[256] = {};
    for (size_t k = 0; fault.empty() && k < flit_columns.size(); k++) {
      if (flit_columns[k]->mask != mask) {
        fault = text_of("column %zu on lanes 0x%02x, expected 0x%02x", k, flit_columns[k]->mask, mask);
        break;
      }
      for (int logical = 0; logical < width; logical++) {
        int segment = int(k) * width + logical;
        std::memcpy(flit + 32 * segment, flit_columns[k]->words[size_t(map_[side][size_t(logical)])].data(), 32);
      }
    }
    if (fault.empty() && std::memcmp(flit, info.flit, 256) != 0)
      fault = "the flit rebuilt from the expected lane order differs from the one decoded";
    if (fault.empty() && !cll_ref::crc64_check(flit)) fault = "rebuilt flit fails its CRC-64";
    if (!fault.empty()) {
      if (!bad_[side]++) first_bad_[side] = text_of("%.3f us, ", double(info.time) * 1e-6) + fault;
    }
  }

  LinkPair& pair_;
  Checks& checks_;
  std::deque<Column> columns_[kSides];
  std::vector<int> map_[kSides];
  uint64_t from_training_[kSides] = {};
  uint64_t judged_[kSides] = {}, bad_[kSides] = {};
  std::string first_bad_[kSides];
  bool armed_[kSides] = {};
};

// Active state, width, reversal and lane lock of both sides against the lane rules
void check_lanes(LinkPair& pair, Checks& checks, const std::string& label, const LaneView view[kSides],
                 const bool working[kSides][kLanes]) {
  for (int side = 0; side < kSides; side++) {
    Status status = read_status(pair, side);
    unsigned need = 0, lost = 0;
    for (int lane : view[side].rx_map) need |= 1u << lane;
    for (int lane = 0; lane < kLanes; lane++)
      if (!working[side][lane]) lost |= 1u << lane;
    bool ok = status.valid && status.state == CLL_STATE_ACTIVE && status.width == unsigned(view[side].width) &&
              (status.lanes_locked & need) == need && (status.lanes_locked & lost) == 0 &&
              pair.monitor[1 - side].width() == view[side].width;
    if (view[side].width >= 2) ok = ok && status.reversed == view[side].reversed;
    checks.check(ok, "lanes " + label + " " + side_name(side),
                 text_of("%s; expected active x%d, reversed %d, receive lanes %s locked, 0x%02x not",
                         cases::describe(status).c_str(), view[side].width, int(view[side].reversed),
                         lanes_text(view[side].rx_map).c_str(), lost));
  }
}

uint64_t accepted_messages(LinkPair& pair) {
  uint64_t total = 0;
  for (int side = 0; side < kSides; side++)
    for (int vc = 0; vc < kChannels; vc++) total += pair.board[side][vc].sent.size();
  return total;
}

// Lanes crossed in a scramble that is the same in both directions, as the lane
// numbering rules require of a physical lane
std::vector<int> scramble() {
  if (kLanes == 2) return {1, 0};
  if (kLanes == 4) return {2, 0, 3, 1};
  return {5, 2, 7, 0, 3, 6, 1, 4};
}

struct LaneCut {
  int lane;          // A's physical lane of the pair
  bool a_to_b;       // that direction is lost
  bool b_to_a;
};

// Losses of each step, added to the ones before. The two directions of a lane
// pair are lost apart, so each side finds other lanes failed and the usable lanes
// are what both directions keep.
std::vector<std::vector<LaneCut>> loss_steps() {
  if (kLanes == 2) return {{{0, true, false}}};
  if (kLanes == 4) return {{{0, true, false}, {2, false, true}}, {{3, false, true}}};
  return {{{0, true, false}, {2, false, true}, {5, true, true}},
          {{3, false, true}, {6, true, false}},
          {{1, true, false}, {7, false, true}}};
}

}  // namespace

// Striping and lane order at every width, lanes crossed in a scramble, lanes lost
// one direction at a time down to x1, then every lane back and full width again
int test_lanes_audit_stripe(Checks& checks, uint64_t seed, bool trace) {
  PairOptions setup = options(seed, trace, "lanes_audit_stripe");
  LinkPair pair(checks, setup);
  const std::vector<int> cross = scramble();
  int wiring[kSides][kLanes];
  bool working[kSides][kLanes];
  for (int lane = 0; lane < kLanes; lane++) {
    pair.channel[0].lane_map[lane] = cross[size_t(lane)];
    pair.channel[1].lane_map[cross[size_t(lane)]] = lane;
  }
  for (int side = 0; side < kSides; side++)
    for (int lane = 0; lane < kLanes; lane++) {
      wiring[side][lane] = pair.channel[side].lane_map[lane];
      working[side][lane] = true;
    }
  checks.note("A lane l wired to B lane " + lanes_text(cross) + "[l] in both directions");

  LaneWatch watch(pair, checks);
  LaneView view[kSides];
  expected_lanes(wiring, working, kLanes, view);
  for (int side = 0; side < kSides; side++) watch.expect(side, view[side].tx_map, 1);
  if (!bring_up(pair, "training")) return 1;
  for (int side = 0; side < kSides; side++)
    checks.check(set_timeout(pair, side, kStepTimeout), "TRAIN_TIMEOUT " + side_name(side),
                 std::to_string(kStepTimeout));
  traffic(pair, 0.8, 0.9);
  pair.run_cycles(kWarmCycles);
  check_lanes(pair, checks, "x" + std::to_string(kLanes), view, working);
  watch.report("x" + std::to_string(kLanes));

  Counts before[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
  int last_width = view[0].width;
  int step_number = 0;
  for (const auto& step : loss_steps()) {
    step_number++;
    bool in_width[kSides] = {};
    for (const LaneCut& cut : step) {
      if (cut.a_to_b) {
        int lane = cross[size_t(cut.lane)];
        pair.channel[0].lost[lane] = true;
        working[1][lane] = false;
        in_width[1] = in_width[1] || std::count(view[1].rx_map.begin(), view[1].rx_map.end(), lane) > 0;
      }
      if (cut.b_to_a) {
        pair.channel[1].lost[cut.lane] = true;
        working[0][cut.lane] = false;
        in_width[0] = in_width[0] || std::count(view[0].rx_map.begin(), view[0].rx_map.end(), cut.lane) > 0;
      }
    }
    uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    expected_lanes(wiring, working, kLanes, view);
    for (int side = 0; side < kSides; side++) watch.expect(side, view[side].tx_map, trainings[side] + 1);
    std::string label = text_of("step %d x%d", step_number, view[0].width);
    checks.note(text_of("%s: A sends on %s, B sends on %s", label.c_str(), lanes_text(view[0].tx_map).c_str(),
                        lanes_text(view[1].tx_map).c_str()));
    if (!in_width[0] && !in_width[1]) request_retrain(pair, 0);

    bool up = wait_retrained(pair, trainings, kUpCycles);
    checks.check(up, "retrain " + label, up ? "both directions trained again" : "no training after the loss");
    if (!up) break;
    pair.run_cycles(kWarmCycles);
    check_lanes(pair, checks, label, view, working);
    watch.report(label);

    bool narrower = view[0].width < last_width;
    for (int side = 0; side < kSides; side++) {
      Counts now = read_counts(pair, side);
      Counts delta = difference(now, before[side]);
      bool ok = delta.valid && delta.degrades == (narrower ? 1u : 0u) && delta.failures == 0 && delta.down == 0 &&
                delta.retrains >= 1 && delta.lock_losses == (in_width[side] ? 1u : 0u);
      checks.check(ok, "counters " + label + " " + side_name(side),
                   describe(delta) + text_of("; expected degrades +%d, lock losses +%d, no failure",
                                             narrower ? 1 : 0, in_width[side] ? 1 : 0));
      before[side] = now;
    }
    last_width = view[0].width;
  }

  // Every lane back; the width cap was never lowered, so a retrain returns to full width
  for (int side = 0; side < kSides; side++)
    for (int lane = 0; lane < kLanes; lane++) {
      pair.channel[side].lost[lane] = false;
      working[side][lane] = true;
    }
  pair.run_cycles(200);
  uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
  expected_lanes(wiring, working, kLanes, view);
  for (int side = 0; side < kSides; side++) watch.expect(side, view[side].tx_map, trainings[side] + 1);
  checks.check(request_retrain(pair, 0), "retrain request", "CONTROL.RETRAIN written at A");
  bool up = wait_retrained(pair, trainings, kUpCycles);
  checks.check(up, "retrain full width", up ? "both directions trained again" : "no training after the request");
  if (up) {
    pair.run_cycles(kWarmCycles);
    check_lanes(pair, checks, "back to x" + std::to_string(kLanes), view, working);
    watch.report("back to x" + std::to_string(kLanes));
    for (int side = 0; side < kSides; side++) {
      Counts delta = difference(read_counts(pair, side), before[side]);
      checks.check(delta.valid && delta.degrades == 0 && delta.failures == 0 && delta.lock_losses == 0 &&
                       delta.down == 0 && delta.retrains >= 1,
                   "counters back to full width " + side_name(side),
                   describe(delta) + "; expected no degrade, failure or lock loss");
    }
  }
  pair.drain(400000);
  pair.finish();
  return 0;
}

// Skew of exactly 16 words between lanes at several clock phases must train at
// full width, and 23 words must fail every width and end in down
int test_lanes_audit_skew(Checks& checks, uint64_t seed, bool trace) {
  const int trials = 4;
  for (int trial = 0; trial < trials; trial++) {
    PairOptions setup = options(seed * 1000 + uint64_t(trial), trace, "lanes_audit_skew");
    // Even trials: one lane 16 words late. Odd trials: one lane 16 words early.
    for (int side = 0; side < kSides; side++) {
      int odd_lane = (trial + side * 3) % kLanes;
      for (int lane = 0; lane < kLanes; lane++) {
        bool odd = lane == odd_lane;
        setup.skew[side][lane] = (trial % 2 == 0) == odd ? kSkewLimit : 0;
      }
    }
    if (trial == 3) setup.reversed[0] = setup.reversed[1] = true;
    std::string label = text_of("trial %d (A->B lane %d, B->A lane %d %s by %d words%s)", trial, trial % kLanes,
                                (trial + 3) % kLanes, trial % 2 == 0 ? "late" : "early", kSkewLimit,
                                trial == 3 ? ", lanes reversed" : "");
    checks.note(label);
    LinkPair pair(checks, setup);
    LaneWatch watch(pair, checks);
    int wiring[kSides][kLanes];
    bool working[kSides][kLanes];
    for (int side = 0; side < kSides; side++)
      for (int lane = 0; lane < kLanes; lane++) {
        wiring[side][lane] = pair.channel[side].lane_map[lane];
        working[side][lane] = true;
      }
    LaneView view[kSides];
    expected_lanes(wiring, working, kLanes, view);
    for (int side = 0; side < kSides; side++) watch.expect(side, view[side].tx_map, 1);
    if (!bring_up(pair, "training " + label)) continue;
    traffic(pair, 0.9, 0.9);
    pair.run_cycles(kWarmCycles);
    check_lanes(pair, checks, label, view, working);
    watch.report(label);
    for (int side = 0; side < kSides; side++) {
      Counts counts = read_counts(pair, side);
      checks.check(counts.valid && counts.retrains == 0 && counts.failures == 0 && counts.lock_losses == 0,
                   "no retrain " + label + " " + side_name(side), describe(counts));
    }
    pair.drain(200000);
    pair.finish();
  }

  // Over the limit on one lane of A->B alone. Short steps, written before detect ends.
  PairOptions setup = options(seed * 1000 + 9, trace, "lanes_audit_skew");
  for (auto& side : setup.skew)
    for (auto& words : side) words = 0;
  setup.skew[0][kLanes - 1] = kSkewAlwaysFails;
  checks.note(text_of("A->B lane %d late by %d words", kLanes - 1, kSkewAlwaysFails));
  LinkPair pair(checks, setup);
  pair.run_cycles(8);
  pair.set_lane_reset(0, false);
  pair.set_lane_reset(1, false);
  pair.run_cycles(3);
  pair.set_core_reset(0, false);
  pair.set_core_reset(1, false);
  for (int side = 0; side < kSides; side++) write_reg(pair, side, CLL_REG_TRAIN_TIMEOUT, 4000);
  int steps = 1;
  for (int width = kLanes; width > 1; width /= 2) steps++;
  bool down = false;
  for (int round = 0; round < 60 && !down; round++) {
    pair.run_cycles(2000);
    Status status = read_status(pair, 1);
    down = status.valid && status.state == CLL_STATE_DOWN;
  }
  checks.check(down, "down over the skew limit", down ? "B in the down state" : "B never reached down");
  Counts counts = read_counts(pair, 1);
  checks.check(counts.valid && counts.failures == uint32_t(steps) && counts.down == 1,
               "failures over the skew limit B",
               describe(counts) + text_of("; expected %d training failures (x%d to x1) and one link down", steps,
                                          kLanes));
  checks.check(pair.monitor[0].trainings == 0 && pair.monitor[1].trainings == 0, "no flits over the skew limit",
               text_of("%llu trainings ended in flits",
                       (unsigned long long)(pair.monitor[0].trainings + pair.monitor[1].trainings)));
  return 0;
}

// Skew of 17 to 22 words, where the outcome depends on the clock phases. Each
// pair must either train at full width and carry its traffic intact, or fail
// every width and go down, because a deskew failure is tied to no lane.
int test_lanes_audit_skew_between(Checks& checks, uint64_t seed, bool trace) {
  int steps = 1;
  for (int width = kLanes; width > 1; width /= 2) steps++;
  for (int words = kSkewLimit + 1; words < kSkewAlwaysFails; words++) {
    PairOptions setup = options(seed * 1000 + uint64_t(words), trace, "lanes_audit_skew_between");
    for (auto& side : setup.skew)
      for (auto& skew : side) skew = 0;
    int lane = words % kLanes;
    setup.skew[0][lane] = words;
    LinkPair pair(checks, setup);
    LaneWatch watch(pair, checks);
    int wiring[kSides][kLanes];
    bool working[kSides][kLanes];
    for (int side = 0; side < kSides; side++)
      for (int l = 0; l < kLanes; l++) {
        wiring[side][l] = pair.channel[side].lane_map[l];
        working[side][l] = true;
      }
    LaneView view[kSides];
    expected_lanes(wiring, working, kLanes, view);
    for (int side = 0; side < kSides; side++) watch.expect(side, view[side].tx_map, 1);
    pair.run_cycles(8);
    pair.set_lane_reset(0, false);
    pair.set_lane_reset(1, false);
    pair.run_cycles(3);
    pair.set_core_reset(0, false);
    pair.set_core_reset(1, false);
    for (int side = 0; side < kSides; side++) write_reg(pair, side, CLL_REG_TRAIN_TIMEOUT, 4000);
    std::string label = text_of("A->B lane %d late by %d words", lane, words);

    // Up at full width, or B down
    bool up = false, down = false;
    for (int round = 0; round < 60 && !up && !down; round++) {
      up = pair.run_until([&] { return pair.link_up(); }, 2000);
      if (!up) {
        Status status = read_status(pair, 1);
        down = status.valid && status.state == CLL_STATE_DOWN;
      }
    }
    if (up) {
      traffic(pair, 0.9, 0.9);
      pair.run_cycles(kWarmCycles);
      check_lanes(pair, checks, label, view, working);
      watch.report(label);
      Counts counts = read_counts(pair, 1);
      checks.check(counts.valid && counts.failures == 0 && counts.retrains == 0, "trained " + label,
                   describe(counts));
      pair.drain(200000);
      pair.finish();
      std::printf("MEASURED lanes_audit_skew_between: %s trained at x%d\n", label.c_str(), view[0].width);
    } else {
      Counts counts = read_counts(pair, 1);
      checks.check(down && counts.valid && counts.failures == uint32_t(steps) && counts.down == 1 &&
                       pair.monitor[0].trainings == 0 && pair.monitor[1].trainings == 0,
                   "failed " + label,
                   describe(counts) + text_of("; expected either full width or %d failures, down and no flits",
                                              steps));
      std::printf("MEASURED lanes_audit_skew_between: %s went down\n", label.c_str());
    }
  }
  return 0;
}

// Skew that changes between trainings. Both sides are held in detect by withheld
// PHY acknowledges until the channel is empty, the lane delays change, and the
// link must come back at full width each time with nothing lost
int test_lanes_audit_skew_change(Checks& checks, uint64_t seed, bool trace) {
  PairOptions setup = options(seed, trace, "lanes_audit_skew_change");
  for (int side = 0; side < kSides; side++)
    for (int lane = 0; lane < kLanes; lane++) setup.skew[side][lane] = lane == 0 ? kSkewLimit : 0;
  LinkPair pair(checks, setup);
  LaneWatch watch(pair, checks);
  int wiring[kSides][kLanes];
  bool working[kSides][kLanes];
  for (int side = 0; side < kSides; side++)
    for (int lane = 0; lane < kLanes; lane++) {
      wiring[side][lane] = pair.channel[side].lane_map[lane];
      working[side][lane] = true;
    }
  LaneView view[kSides];
  expected_lanes(wiring, working, kLanes, view);
  for (int side = 0; side < kSides; side++) watch.expect(side, view[side].tx_map, 1);
  if (!bring_up(pair, "training")) return 1;
  for (int side = 0; side < kSides; side++) set_timeout(pair, side, kStepTimeout);
  traffic(pair, 0.8, 0.9);
  pair.run_cycles(kWarmCycles);
  check_lanes(pair, checks, "first skew", view, working);

  const uint64_t base = setup.channel_delay_cycles * kLanePeriod;
  std::mt19937_64 rng(seed * 31 + 5);
  for (int round = 1; round <= 3; round++) {
    int skew[kSides][kLanes];
    for (int side = 0; side < kSides; side++)
      for (int lane = 0; lane < kLanes; lane++) {
        if (round == 1) skew[side][lane] = lane == kLanes - 1 ? kSkewLimit : 0;
        else if (round == 2) skew[side][lane] = int(rng() % (kSkewLimit + 1));
        else skew[side][lane] = (lane + side) % 2 ? kSkewLimit : 0;
      }
    Counts before[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
    for (int side = 0; side < kSides; side++)
      for (int lane = 0; lane < kLanes; lane++) pair.phy[side][lane].ack_withheld = true;
    uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    request_retrain(pair, 0);
    request_retrain(pair, 1);

    // Both transmit ports quiet for longer than the slowest lane of the channel
    const uint64_t empty_after = base + uint64_t(kSkewLimit + 8) * kLanePeriod;
    bool empty = pair.run_until(
        [&] {
          return pair.now() > watch.last_word[0] + empty_after && pair.now() > watch.last_word[1] + empty_after;
        },
        20000);
    checks.check(empty, text_of("quiet round %d", round),
                 empty ? "both sides held in detect, channel empty" : "the lanes never fell quiet");
    std::string pattern;
    for (int side = 0; side < kSides; side++)
      for (int lane = 0; lane < kLanes; lane++) {
        pair.channel[side].delay[lane] = base + uint64_t(skew[side][lane]) * kLanePeriod;
        pattern += text_of("%s%d", lane ? "," : (side ? " B->A " : "A->B "), skew[side][lane]);
      }
    checks.note(text_of("round %d skew in words:%s", round, pattern.c_str()));
    for (int side = 0; side < kSides; side++)
      for (int lane = 0; lane < kLanes; lane++) pair.phy[side][lane].ack_withheld = false;
    for (int side = 0; side < kSides; side++) watch.expect(side, view[side].tx_map, trainings[side] + 1);

    bool up = wait_retrained(pair, trainings, kUpCycles);
    checks.check(up, text_of("retrain round %d", round), up ? "both directions trained again" : "link not up");
    if (!up) break;
    pair.run_cycles(kWarmCycles);
    check_lanes(pair, checks, text_of("round %d", round), view, working);
    watch.report(text_of("round %d", round));
    for (int side = 0; side < kSides; side++) {
      Counts delta = difference(read_counts(pair, side), before[side]);
      checks.check(delta.valid && delta.retrains == 1 && delta.failures == 0 && delta.degrades == 0 &&
                       delta.lock_losses == 0,
                   text_of("counters round %d %s", round, side_name(side).c_str()),
                   describe(delta) + "; expected one retrain and nothing else");
    }
  }
  pair.drain(400000);
  pair.finish();
  return 0;
}

namespace {

// One retrain cause at a time on an active link with traffic both ways
class CauseBench {
 public:
  CauseBench(LinkPair& pair, Checks& checks, LaneWatch& watch) : pair_(pair), checks_(checks), watch_(watch) {
    for (int side = 0; side < kSides; side++)
      for (int lane = 0; lane < kLanes; lane++) {
        wiring_[side][lane] = pair.channel[side].lane_map[lane];
        working_[side][lane] = true;
      }
    expected_lanes(wiring_, working_, kLanes, view_);
  }

  // Loses both directions of every lane pair but A's lane 0, so the link runs at x1
  void narrow_to_one() {
    for (int lane = 1; lane < kLanes; lane++) {
      pair_.channel[1].lost[lane] = true;
      working_[0][lane] = false;
      int facing = wiring_[0][lane];
      pair_.channel[0].lost[facing] = true;
      working_[1][facing] = false;
    }
    expected_lanes(wiring_, working_, kLanes, view_);
  }

  void begin(const std::string& label) {
    label_ = label;
    checks_.note("cause: " + label);
    for (int side = 0; side < kSides; side++) {
      before_[side] = read_counts(pair_, side);
      trainings_[side] = pair_.monitor[side].trainings;
      for (int lane = 0; lane < kLanes; lane++) resets_[side][lane] = pair_.phy[side][lane].resets;
      watch_.expect(side, view_[side].tx_map, trainings_[side] + 1);
      watch_.arm_training(side);
    }
  }

  // Waits for both sides up again, then judges the counts: retrains as given,
  // lock losses as given, no failure, degrade or link down, and one PHY reset
  // request on every lane in each detect, that is one per retrain
  // What one side must count over a cause. Detects are the retrains plus
  // extra_detects, each with one PHY reset request on every lane.
  struct Expect {
    uint32_t retrains_min = 1, retrains_max = 1, lock_losses = 0, replay_limit = 0, extra_detects = 0;
    bool lock_loss_either = false;  // 0 or lock_losses
  };

  bool end(const uint32_t retrains[kSides], const uint32_t lock_losses[kSides], uint32_t replay_limit_a) {
    Expect expect[kSides];
    for (int side = 0; side < kSides; side++) {
      expect[side].retrains_min = expect[side].retrains_max = retrains[side];
      expect[side].lock_losses = lock_losses[side];
    }
    expect[0].replay_limit = replay_limit_a;
    return end(expect);
  }

  bool end(const Expect expect[kSides]) {
    bool up = pair_.run_until(
        [&] {
          return pair_.monitor[0].trainings > trainings_[0] && pair_.monitor[1].trainings > trainings_[1] &&
                 pair_.link_up();
        },
        kUpCycles * 2);
    checks_.check(up, "up after " + label_, up ? "both directions trained again" : "link not up");
    if (!up) return false;
    pair_.run_cycles(kWarmCycles);
    check_lanes(pair_, checks_, label_, view_, working_);
    watch_.report(label_);
    for (int side = 0; side < kSides; side++) {
      const Expect& want = expect[side];
      Counts delta = difference(read_counts(pair_, side), before_[side]);
      bool ok = delta.valid && delta.retrains >= want.retrains_min && delta.retrains <= want.retrains_max &&
                (delta.lock_losses == want.lock_losses || (want.lock_loss_either && delta.lock_losses == 0)) &&
                delta.failures == 0 && delta.degrades == 0 &&
                delta.down == 0 && delta.replay_limit == want.replay_limit;
      std::string range = want.retrains_min == want.retrains_max
                              ? std::to_string(want.retrains_min)
                              : text_of("%u to %u", want.retrains_min, want.retrains_max);
      checks_.check(ok, "counters " + label_ + " " + side_name(side),
                    describe(delta) + text_of("; expected retrains +%s, lock losses +%u, replay limit +%u",
                                              range.c_str(), want.lock_losses, want.replay_limit));
      std::string requests;
      bool one_each = true;
      uint32_t detects = delta.retrains + want.extra_detects;
      for (int lane = 0; lane < kLanes; lane++) {
        uint64_t count = pair_.phy[side][lane].resets - resets_[side][lane];
        requests += text_of("%s%llu", lane ? "," : "", (unsigned long long)count);
        one_each = one_each && count == detects;
      }
      checks_.check(one_each, "PHY reset requests " + label_ + " " + side_name(side),
                    "requests per lane " + requests + text_of(" for %u detects", detects));
    }
    return true;
  }

  const LaneView& view(int side) const { return view_[side]; }

 private:
  LinkPair& pair_;
  Checks& checks_;
  LaneWatch& watch_;
  int wiring_[kSides][kLanes];
  bool working_[kSides][kLanes];
  LaneView view_[kSides];
  std::string label_;
  Counts before_[kSides];
  uint64_t trainings_[kSides] = {};
  uint64_t resets_[kSides][kLanes] = {};
};

// Channel delay of the slowest transmit lane of the width, the time a column
// takes to reach the partner whole
uint64_t width_delay(LinkPair& pair, int sender, const std::vector<int>& tx_map) {
  uint64_t delay = 0;
  for (int lane : tx_map) delay = std::max(delay, pair.channel[sender].delay[lane]);
  return delay;
}

}  // namespace

// Each retrain cause alone: a register request, lock low alone, signal detect
// low alone, bad flits with training words at two settings and with the cause
// off, a lost partner marker, and no flit framed after entering active
int test_lanes_audit_causes(Checks& checks, uint64_t seed, bool trace, bool narrow) {
  PairOptions setup = options(seed, trace, narrow ? "lanes_audit_causes_x1" : "lanes_audit_causes");
  LinkPair pair(checks, setup);
  LaneWatch watch(pair, checks);
  CauseBench bench(pair, checks, watch);
  for (int side = 0; side < kSides; side++) watch.expect(side, bench.view(side).tx_map, 1);
  if (!bring_up(pair, "training")) return 1;
  for (int side = 0; side < kSides; side++) set_timeout(pair, side, kStepTimeout);
  traffic(pair, 0.8, 0.9);
  pair.run_cycles(kWarmCycles);
  if (narrow) {
    // Every lane pair but one lost, so each cause below meets a link at x1
    uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    bench.narrow_to_one();
    for (int side = 0; side < kSides; side++) watch.expect(side, bench.view(side).tx_map, trainings[side] + 1);
    bool up = wait_retrained(pair, trainings, kUpCycles);
    checks.check(up && bench.view(0).width == 1, "narrowed to x1", up ? "both directions trained again" : "link not up");
    if (!up) return 1;
    pair.run_cycles(kWarmCycles);
  }
  const uint64_t flit = flit_time_ps(bench.view(0).width);
  const uint32_t one[kSides] = {1, 1}, none[kSides] = {0, 0};

  // Register request
  bench.begin("RETRAIN at A");
  checks.check(request_retrain(pair, 0), "RETRAIN written", "A");
  bench.end(one, none, 0);

  // Lock low alone, then signal detect low alone, on a receive lane of A's width
  for (int signal = 0; signal < 2; signal++) {
    int lane = bench.view(0).rx_map.back();
    bench.begin(text_of("%s low alone on A lane %d", signal ? "signal detect" : "lock", lane));
    PhyLane& phy = pair.phy[0][lane];
    (signal ? phy.signal_forced_low : phy.lock_forced_low) = true;
    pair.run_cycles(90);
    (signal ? phy.signal_forced_low : phy.lock_forced_low) = false;
    const uint32_t lock_a[kSides] = {1, 0};
    bench.end(one, lock_a, 0);
  }

  // B retrains on request, and A must follow after RETRAIN_BAD_FLITS bad flits,
  // each holding B's training words
  for (uint32_t bad_flits : {15u, 1u}) {
    checks.check(write_reg(pair, 0, CLL_REG_RETRAIN_BAD_FLITS, bad_flits), "RETRAIN_BAD_FLITS",
                 text_of("A at %u", bad_flits));
    bench.begin(text_of("bad flits at A, RETRAIN_BAD_FLITS %u", bad_flits));
    checks.check(request_retrain(pair, 1), "RETRAIN written", "B");
    bench.end(one, none, 0);
    // B's first training word after the request reaches A; A's flits must go on
    // until that many flits of training words can have come in
    uint64_t arrival = watch.first_training_after[1] + width_delay(pair, 1, bench.view(1).tx_map);
    uint64_t quiet = watch.data_before_training[0];
    double after = (double(quiet) - double(arrival)) / double(flit);
    bool seen = watch.first_training_after[1] && watch.first_training_type[1] == cll_ref::kTsLock && quiet;
    std::printf("MEASURED lanes_audit_causes: A's last flit word %.2f flit times after B's first TS_LOCK reached A, "
                "RETRAIN_BAD_FLITS %u\n", after, bad_flits);
    checks.check(seen && after >= double(bad_flits) - 1.0 &&
                     double(quiet) <= double(arrival) + double(bad_flits) * double(flit) + double(kReactCycles * kCorePeriod),
                 text_of("bad flit count %u", bad_flits),
                 text_of("A's last flit word %.2f flit times after B's first TS_LOCK arrived, expected %u - 1 to %u "
                         "flit times and %llu cycles", after, bad_flits, bad_flits, (unsigned long long)kReactCycles));
  }

  // With the count at zero the bad-flit cause is off, and A follows after 16
  // bad flits made of B's training words alone, the partner training cause
  {
    const uint32_t partner_flits = 16;
    checks.check(write_reg(pair, 0, CLL_REG_RETRAIN_BAD_FLITS, 0), "RETRAIN_BAD_FLITS", "A at 0");
    checks.check(set_timeout(pair, 1, 0), "TRAIN_TIMEOUT", "B at 0, so B waits in lock for A");
    bench.begin("bad flits at A, RETRAIN_BAD_FLITS 0");
    checks.check(request_retrain(pair, 1), "RETRAIN written", "B");
    bench.end(one, none, 0);
    uint64_t arrival = watch.first_training_after[1] + width_delay(pair, 1, bench.view(1).tx_map);
    uint64_t quiet = watch.data_before_training[0];
    double after = (double(quiet) - double(arrival)) / double(flit);
    bool seen = watch.first_training_after[1] && watch.first_training_type[1] == cll_ref::kTsLock && quiet;
    std::printf("MEASURED lanes_audit_causes: with RETRAIN_BAD_FLITS 0, A's last flit word %.2f flit times after "
                "B's first TS_LOCK reached A\n", after);
    checks.check(seen && after >= double(partner_flits) - 1.0 &&
                     double(quiet) <= double(arrival) + double(partner_flits) * double(flit) +
                                          double(kReactCycles * kCorePeriod),
                 "partner training cause",
                 text_of("A's last flit word %.2f flit times after B's first TS_LOCK arrived, expected %u - 1 to %u "
                         "flit times and %llu cycles", after, partner_flits, partner_flits,
                         (unsigned long long)kReactCycles));
    write_reg(pair, 0, CLL_REG_RETRAIN_BAD_FLITS, CLL_RETRAIN_BAD_FLITS_RESET);
    set_timeout(pair, 1, kStepTimeout);
  }

  // B's start marker lost on its way to A. A enters active on its own marker and
  // sees B's flits in place of training words, so 16 such columns retrain it.
  {
    bool breaking = true;
    uint64_t first_lost = 0, a_start = 0;
    watch.loss = [&](int side, int, const LaneWord& word, uint64_t now) {
      cll_ref::TsWord ts;
      if (!cll_ref::ts_parse(word.data(), &ts) || ts.type != cll_ref::kTsStart) return false;
      if (side == 0) {
        if (!a_start && pair.monitor[0].trainings > 0) a_start = now;
        return false;
      }
      if (!breaking) return false;
      if (!first_lost) first_lost = now;
      return true;
    };
    bench.begin("B's start marker lost");
    uint64_t trainings_a = pair.monitor[0].trainings;
    a_start = 0;
    checks.check(request_retrain(pair, 0), "RETRAIN written", "A");
    // A sends flits, then trains again; from then on the marker passes
    bool second = pair.run_until(
        [&] { return pair.monitor[0].trainings > trainings_a && !pair.monitor[0].in_flits(); }, kUpCycles);
    uint64_t quiet = watch.last_data_word[0];
    breaking = false;
    checks.check(second, "marker lost, A trains again", second ? "A left active" : "A stayed active");
    const uint32_t twice[kSides] = {2, 2};
    bench.end(twice, none, 0);
    watch.loss = nullptr;
    uint64_t arrival = first_lost + width_delay(pair, 1, bench.view(1).tx_map);
    uint64_t counted_from = std::max(arrival, a_start);
    double after = (double(quiet) - double(arrival)) / double(kLanePeriod);
    std::printf("MEASURED lanes_audit_causes: A's last flit word %.1f lane cycles after B's first lost TS_START "
                "reached A\n", after);
    checks.check(first_lost && a_start && second && after >= 15.0 &&
                     quiet <= counted_from + 16 * kLanePeriod + kReactCycles * kCorePeriod,
                 "16 columns without the marker",
                 text_of("A's last flit word %.1f lane cycles after B's first lost TS_START arrived (A's own marker "
                         "at %+.1f), expected 15 and at most 16 lane cycles and %llu cycles after the later",
                         after, (double(a_start) - double(arrival)) / double(kLanePeriod),
                         (unsigned long long)kReactCycles));
  }

  // Nothing reaches A after B's marker while lock and signal detect stay up, so
  // A frames no flit and retrains one TRAIN_TIMEOUT after entering active
  {
    const uint32_t timeout = 4000;
    checks.check(set_timeout(pair, 0, timeout), "TRAIN_TIMEOUT", "A at 4000");
    bool holding = false, armed = false;
    uint64_t a_start = 0;
    uint64_t hold_from[kLanes] = {};
    watch.loss = [&](int side, int, const LaneWord& word, uint64_t now) {
      cll_ref::TsWord ts;
      bool training = cll_ref::ts_parse(word.data(), &ts);
      if (side == 0 && training && ts.type == cll_ref::kTsStart && !a_start && armed) a_start = now;
      // B's first flit word after its training: hold each of A's receive lanes from its arrival on
      if (side == 1 && !training && armed && watch.first_training_after[1] && !holding) {
        holding = true;
        for (int lane = 0; lane < kLanes; lane++) hold_from[pair.channel[1].lane_map[lane]] =
            now + pair.channel[1].delay[lane] - kLanePeriod / 2;
      }
      return false;
    };
    TrainingTrace words(checks);
    watch.training_trace = &words;
    bench.begin("no flit framed at A");
    armed = true;
    uint64_t trainings_a = pair.monitor[0].trainings;
    checks.check(request_retrain(pair, 0), "RETRAIN written", "A");
    bool held[kLanes] = {};
    bool second = pair.run_until(
        [&] {
          for (int lane = 0; lane < kLanes; lane++)
            if (holding && !held[lane] && pair.now() >= hold_from[lane]) {
              held[lane] = true;
              pair.channel[1].hold(lane, UINT64_MAX);
            }
          return pair.monitor[0].trainings > trainings_a && !pair.monitor[0].in_flits();
        },
        kUpCycles);
    uint64_t quiet = watch.last_data_word[0];
    armed = false;
    checks.note(text_of("B's flits held at A from %.3f us; A's first TS_START at %.3f us; A %s, B %s",
                        holding ? double(*std::min_element(hold_from, hold_from + kLanes)) * 1e-6 : -1.0,
                        double(a_start) * 1e-6, cases::describe(read_status(pair, 0)).c_str(),
                        cases::describe(read_status(pair, 1)).c_str()));
    // A sends training words again, so its detect has reset the PHY lanes, which emptied them
    for (int lane = 0; lane < kLanes; lane++) pair.channel[1].hold(lane, 0);
    checks.check(second && holding, "no flit framed, A trains again", second ? "A left active" : "A stayed active");
    bench.end(std::array<uint32_t, kSides>{2, 2}.data(), none, 0);
    watch.loss = nullptr;
    double after = cycles_of(quiet - a_start);
    std::printf("MEASURED lanes_audit_causes: A's last flit word %.0f cycles after its first TS_START, "
                "TRAIN_TIMEOUT %u\n", after, timeout);
    checks.check(a_start && after >= double(timeout) - 64.0 && after <= double(timeout + kReactCycles) + 64.0,
                 "no flit framed timeout",
                 text_of("A's last flit word %.0f cycles after its first TS_START, expected TRAIN_TIMEOUT %u, "
                         "less 64 cycles for the lane FIFO and plus %llu and 64 cycles", after, timeout,
                         (unsigned long long)kReactCycles));
    set_timeout(pair, 0, kStepTimeout);
  }

  pair.drain(400000);
  pair.finish();
  return 0;
}

// Events that end A's lock or configure step at once: a lane reset in either
// step, and lock or signal detect falling on a locked lane in configure. Each
// sends A through retrain to detect with no event and no failure, and the link
// returns at full width.
int test_lanes_audit_step_events(Checks& checks, uint64_t seed, bool trace) {
  PairOptions setup = options(seed, trace, "lanes_audit_step_events");
  LinkPair pair(checks, setup);
  LaneWatch watch(pair, checks);
  CauseBench bench(pair, checks, watch);
  for (int side = 0; side < kSides; side++) watch.expect(side, bench.view(side).tx_map, 1);
  if (!bring_up(pair, "training")) return 1;
  for (int side = 0; side < kSides; side++) set_timeout(pair, side, kStepTimeout);
  traffic(pair, 0.8, 0.9);
  pair.run_cycles(kWarmCycles);

  enum class Event { kLaneReset, kLockLow, kSignalLow };
  struct Case {
    const char* name;
    Event event;
    uint8_t step_type;  // A's training word when the event is placed
    unsigned state;
  };
  const Case cases_list[] = {
      {"lane reset in lock", Event::kLaneReset, cll_ref::kTsLock, CLL_STATE_LOCK},
      {"lane reset in configure", Event::kLaneReset, cll_ref::kTsConfig, CLL_STATE_CONFIGURE},
      {"lock low in configure", Event::kLockLow, cll_ref::kTsConfig, CLL_STATE_CONFIGURE},
      {"signal detect low in configure", Event::kSignalLow, cll_ref::kTsConfig, CLL_STATE_CONFIGURE},
  };
  for (const Case& item : cases_list) {
    uint8_t seen_type = 0;
    watch.loss = [&](int side, int, const LaneWord& word, uint64_t) {
      cll_ref::TsWord ts;
      if (side == 0 && cll_ref::ts_parse(word.data(), &ts)) seen_type = ts.type;
      return false;
    };
    TrainingTrace words(checks);
    watch.training_trace = &words;
    bench.begin(std::string(item.name) + " at A");
    seen_type = 0;
    checks.check(request_retrain(pair, 0), "RETRAIN written", "A");
    bool reached = pair.run_until([&] { return seen_type == item.step_type; }, kUpCycles);
    Status status = read_status(pair, 0);
    checks.check(reached && status.valid && status.state == item.state, std::string("A's step before ") + item.name,
                 cases::describe(status));
    int lane = bench.view(0).rx_map.front();
    switch (item.event) {
      case Event::kLaneReset:
        pair.set_lane_reset(0, true);
        pair.run_cycles(10);
        pair.set_lane_reset(0, false);
        break;
      case Event::kLockLow:
        pair.phy[0][lane].lock_forced_low = true;
        pair.run_cycles(90);
        pair.phy[0][lane].lock_forced_low = false;
        break;
      case Event::kSignalLow:
        pair.phy[0][lane].signal_forced_low = true;
        pair.run_cycles(90);
        pair.phy[0][lane].signal_forced_low = false;
        break;
    }
    watch.loss = nullptr;
    // A counts the requested retrain and one more detect for the event. An event
    // in configure may meet B's words from before B restarted its own step, so A
    // can start its marker on them and retrain once more when B's TS_CONFIG
    // without rx_ready follows (Configure, the marker on stale words). B
    // restarts its step or retrains, once for each of A's returns.
    CauseBench::Expect expect[kSides];
    bool in_configure = item.state == CLL_STATE_CONFIGURE;
    expect[0].retrains_max = in_configure ? 2 : 1;
    expect[0].extra_detects = 1;
    expect[1].retrains_min = 0;
    expect[1].retrains_max = in_configure ? 2 : 1;
    bench.end(expect);
    watch.training_trace = nullptr;
  }

  pair.drain(400000);
  pair.finish();
  return 0;
}

// Lock and signal detect falling on usable lanes outside the width start no
// retrain and count no lock loss
int test_lanes_audit_outside(Checks& checks, uint64_t seed, bool trace) {
  if (kLanes == 2) {
    checks.note("MAX_LANES 2 has no usable lane outside a degraded width, so this test does not run here");
    return 1;
  }
  PairOptions setup = options(seed, trace, "lanes_audit_outside");
  LinkPair pair(checks, setup);
  LaneWatch watch(pair, checks);
  int wiring[kSides][kLanes];
  bool working[kSides][kLanes];
  for (int side = 0; side < kSides; side++)
    for (int lane = 0; lane < kLanes; lane++) {
      wiring[side][lane] = pair.channel[side].lane_map[lane];
      working[side][lane] = true;
    }
  LaneView view[kSides];
  expected_lanes(wiring, working, kLanes, view);
  for (int side = 0; side < kSides; side++) watch.expect(side, view[side].tx_map, 1);
  if (!bring_up(pair, "training")) return 1;
  for (int side = 0; side < kSides; side++) set_timeout(pair, side, kStepTimeout);
  traffic(pair, 0.8, 0.9);
  pair.run_cycles(kWarmCycles);

  // A's last lane lost towards B, which leaves MAX_LANES - 1 usable lanes
  uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
  int lost = pair.channel[0].lane_map[kLanes - 1];
  pair.channel[0].lost[lost] = true;
  working[1][lost] = false;
  expected_lanes(wiring, working, kLanes, view);
  for (int side = 0; side < kSides; side++) watch.expect(side, view[side].tx_map, trainings[side] + 1);
  bool up = wait_retrained(pair, trainings, kUpCycles);
  checks.check(up, "degraded", up ? "both directions trained again" : "link not up");
  if (!up) return 0;
  pair.run_cycles(kWarmCycles);
  check_lanes(pair, checks, "degraded", view, working);

  // Usable lanes outside the width, by receiving side
  std::vector<int> outside[kSides];
  for (int side = 0; side < kSides; side++)
    for (int lane = 0; lane < kLanes; lane++) {
      bool in_width = std::count(view[side].rx_map.begin(), view[side].rx_map.end(), lane) > 0;
      bool usable = working[side][lane] && working[1 - side][wiring[side][lane]];
      if (usable && !in_width) outside[side].push_back(lane);
    }
  checks.note("lanes outside the width: A " + lanes_text(outside[0]) + ", B " + lanes_text(outside[1]));
  Counts before[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
  trainings[0] = pair.monitor[0].trainings;
  trainings[1] = pair.monitor[1].trainings;
  for (int signal = 0; signal < 2; signal++) {
    for (int side = 0; side < kSides; side++)
      for (int lane : outside[side]) (signal ? pair.phy[side][lane].signal_forced_low : pair.phy[side][lane].lock_forced_low) = true;
    pair.run_cycles(300);
    for (int side = 0; side < kSides; side++)
      for (int lane : outside[side]) (signal ? pair.phy[side][lane].signal_forced_low : pair.phy[side][lane].lock_forced_low) = false;
    pair.run_cycles(kWarmCycles);
  }
  for (int side = 0; side < kSides; side++) {
    Counts delta = difference(read_counts(pair, side), before[side]);
    checks.check(delta.valid && delta.retrains == 0 && delta.lock_losses == 0 && pair.monitor[side].trainings == trainings[side],
                 "no retrain for lanes outside the width " + side_name(side),
                 describe(delta) + text_of(", %llu trainings on the wire since",
                                           (unsigned long long)(pair.monitor[side].trainings - trainings[side])));
  }
  check_lanes(pair, checks, "after the drops outside the width", view, working);
  watch.report("degraded");

  pair.drain(400000);
  pair.finish();
  return 0;
}

// A failed training step lowers the width cap, a retrain keeps it, and
// LINK_ENABLE low then high at both ends returns it to MAX_LANES
int test_lanes_audit_cap(Checks& checks, uint64_t seed, bool trace) {
  PairOptions setup = options(seed, trace, "lanes_audit_cap");
  LinkPair pair(checks, setup);
  LaneWatch watch(pair, checks);
  int wiring[kSides][kLanes];
  bool working[kSides][kLanes];
  for (int side = 0; side < kSides; side++)
    for (int lane = 0; lane < kLanes; lane++) {
      wiring[side][lane] = pair.channel[side].lane_map[lane];
      working[side][lane] = true;
    }
  LaneView full[kSides], half[kSides];
  expected_lanes(wiring, working, kLanes, full);
  expected_lanes(wiring, working, kLanes / 2, half);
  for (int side = 0; side < kSides; side++) watch.expect(side, full[side].tx_map, 1);

  // Width bytes of TS_CONFIG without rx_ready, which carry the cap
  bool drop_config = false;
  std::vector<int> caps[kSides];
  watch.loss = [&](int side, int, const LaneWord& word, uint64_t) {
    cll_ref::TsWord ts;
    if (!cll_ref::ts_parse(word.data(), &ts) || ts.type != cll_ref::kTsConfig) return false;
    if (!(ts.flags & cll_ref::kTsRxReady) && (caps[side].empty() || caps[side].back() != ts.width))
      caps[side].push_back(ts.width);
    return side == 1 && drop_config;
  };
  if (!bring_up(pair, "training")) return 1;
  for (int side = 0; side < kSides; side++) set_timeout(pair, side, 4000);
  traffic(pair, 0.8, 0.9);
  pair.run_cycles(kWarmCycles);
  Counts before[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
  auto cap_text = [&](int side) {
    std::string text;
    for (int cap : caps[side]) text += (text.empty() ? "" : ",") + std::to_string(cap);
    return side_name(side) + " (" + text + ")";
  };

  // Every TS_CONFIG from B lost until a training step of A fails
  uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
  for (int side = 0; side < kSides; side++) {
    caps[side].clear();
    watch.expect(side, half[side].tx_map, trainings[side] + 1);
  }
  drop_config = true;
  request_retrain(pair, 0);
  bool failed = false;
  for (int round = 0; round < 100 && !failed; round++) {
    pair.run_cycles(200);
    uint32_t failures = 0;
    failed = read_count(pair, 0, CLL_CNT_LT_TRAIN_FAILURES, &failures) && failures > before[0].failures;
  }
  drop_config = false;
  checks.check(failed, "configure failure at A", failed ? "counted" : "A never failed its step");
  bool up = wait_retrained(pair, trainings, kUpCycles);
  checks.check(up, "up at the lower cap", up ? "both directions trained again" : "link not up");
  if (!up) return 0;
  pair.run_cycles(kWarmCycles);
  check_lanes(pair, checks, text_of("cap x%d", kLanes / 2), half, working);
  watch.report(text_of("cap x%d", kLanes / 2));
  // A's lock step may fail instead of configure, when B's words turn to TS_CONFIG
  // before A has locked every lane, and then A sends no TS_CONFIG at full width
  bool caps_ok = !caps[0].empty() && caps[0].back() == kLanes / 2 && caps[0].size() <= 2 &&
                 (caps[0].size() == 1 || caps[0].front() == kLanes);
  checks.check(caps_ok, "cap on the wire A", "width bytes of TS_CONFIG without rx_ready " + cap_text(0));
  for (int side = 0; side < kSides; side++) {
    Counts now = read_counts(pair, side);
    Counts delta = difference(now, before[side]);
    // B's step may time out beside A's, since both entered configure together
    bool ok = delta.valid && delta.degrades == 1 && delta.down == 0 && delta.lock_losses == 0 &&
              (side == 0 ? delta.failures == 1 : delta.failures <= 1);
    checks.check(ok, "counters cap " + side_name(side),
                 describe(delta) + (side ? "; expected one degrade and at most one failure"
                                         : "; expected one degrade and one failure"));
    before[side] = now;
  }

  // A retrain with every lane good keeps the cap
  for (int side = 0; side < kSides; side++) {
    trainings[side] = pair.monitor[side].trainings;
    caps[side].clear();
    watch.expect(side, half[side].tx_map, trainings[side] + 1);
  }
  request_retrain(pair, 0);
  up = wait_retrained(pair, trainings, kUpCycles);
  checks.check(up, "retrain at the lower cap", up ? "both directions trained again" : "link not up");
  if (!up) return 0;
  pair.run_cycles(kWarmCycles);
  check_lanes(pair, checks, "cap kept", half, working);
  watch.report("cap kept");
  checks.check(!caps[0].empty() && caps[0].front() == kLanes / 2 && caps[0].back() == kLanes / 2,
               "cap kept on the wire A", "width bytes of TS_CONFIG without rx_ready " + cap_text(0));
  for (int side = 0; side < kSides; side++) {
    Counts now = read_counts(pair, side);
    Counts delta = difference(now, before[side]);
    checks.check(delta.valid && delta.degrades == 0 && delta.failures == 0 && delta.down == 0 && delta.retrains >= 1,
                 "counters cap kept " + side_name(side), describe(delta) + "; expected no degrade or failure");
    before[side] = now;
  }

  // LINK_ENABLE low then high at both ends
  for (int side = 0; side < kSides; side++) {
    trainings[side] = pair.monitor[side].trainings;
    caps[side].clear();
    watch.expect(side, full[side].tx_map, trainings[side] + 1);
  }
  for (int side = 0; side < kSides; side++) write_reg(pair, side, CLL_REG_CONTROL, 0, 0x1);
  pair.run_cycles(300);
  for (int side = 0; side < kSides; side++) {
    Status status = read_status(pair, side);
    checks.check(status.valid && status.state == CLL_STATE_RESET, "reset state " + side_name(side),
                 cases::describe(status));
  }
  for (int side = 0; side < kSides; side++)
    write_reg(pair, side, CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK, 0x1);
  up = wait_retrained(pair, trainings, kUpCycles);
  checks.check(up, "up after LINK_ENABLE", up ? "both directions trained again" : "link not up");
  if (up) {
    pair.run_cycles(kWarmCycles);
    check_lanes(pair, checks, "cap restored", full, working);
    watch.report("cap restored");
    for (int side = 0; side < kSides; side++)
      checks.check(!caps[side].empty() && caps[side].front() == kLanes, "cap restored on the wire " + side_name(side),
                   "width bytes of TS_CONFIG without rx_ready " + cap_text(side));
    for (int side = 0; side < kSides; side++) {
      Counts delta = difference(read_counts(pair, side), before[side]);
      checks.check(delta.valid && delta.degrades == 0 && delta.failures == 0 && delta.down == 0,
                   "counters cap restored " + side_name(side), describe(delta) + "; expected no degrade or failure");
    }
  }
  watch.loss = nullptr;
  pair.drain(400000);
  pair.finish();
  return 0;
}

// Skew and a gap on one receive lane in active. A lead of skew plus gap of 16
// words is absorbed, and one of 23 words retrains B with the lock loss event.
int test_lanes_audit_gap(Checks& checks, uint64_t seed, bool trace) {
  const int skew = 10;
  PairOptions setup = options(seed, trace, "lanes_audit_gap");
  for (auto& side : setup.skew)
    for (auto& words : side) words = 0;
  const int late_lane = 1;  // A's transmit lane, late on its way to B
  setup.skew[0][late_lane] = skew;
  LinkPair pair(checks, setup);
  LaneWatch watch(pair, checks);
  CauseBench bench(pair, checks, watch);
  for (int side = 0; side < kSides; side++) watch.expect(side, bench.view(side).tx_map, 1);
  if (!bring_up(pair, "training")) return 1;
  for (int side = 0; side < kSides; side++) set_timeout(pair, side, kStepTimeout);
  traffic(pair, 0.9, 0.9);
  pair.run_cycles(kWarmCycles);
  const int receive_lane = pair.channel[0].lane_map[late_lane];

  // Lead of 16 words: the late lane gets 6 more, in fewer than 6.5 lane cycles
  bench.begin("gap of 6 words on a lane 10 words late");
  uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
  pair.channel[0].hold(receive_lane, pair.now() + 6 * kLanePeriod + kLanePeriod / 2 - 1);
  pair.run_cycles(kWarmCycles);
  Counts absorbed[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
  for (int side = 0; side < kSides; side++)
    checks.check(absorbed[side].valid && pair.monitor[side].trainings == trainings[side],
                 "gap absorbed " + side_name(side),
                 text_of("%llu trainings since the gap, retrains %u, lock losses %u",
                         (unsigned long long)(pair.monitor[side].trainings - trainings[side]), absorbed[side].retrains,
                         absorbed[side].lock_losses));
  checks.check(pair.channel[0].late(receive_lane), "lane still late", "the lane runs behind after the gap");

  // A requested retrain empties the late lane through B's PHY reset
  const uint32_t one[kSides] = {1, 1}, none[kSides] = {0, 0};
  checks.check(request_retrain(pair, 1), "RETRAIN written", "B");
  bench.end(one, none, 0);

  // Lead of 23 words: the late lane gets 13 more
  bench.begin("gap of 13 words on a lane 10 words late");
  pair.channel[0].hold(receive_lane, pair.now() + 13 * kLanePeriod + kLanePeriod / 2);
  const uint32_t lock_b[kSides] = {0, 1};
  bench.end(one, lock_b, 0);

  pair.drain(400000);
  pair.finish();
  return 0;
}

// A slow PHY reset acknowledge on one of A's lanes. An acknowledge that comes
// well inside one eighth of TRAIN_TIMEOUT is waited for and the link trains at
// full width. One that comes after it leaves the lane out of that training, and
// its late arrival in lock, configure or active changes nothing until the next
// detect, which takes the lane back.
int test_lanes_audit_slow_ack(Checks& checks, uint64_t seed, bool trace) {
  PairOptions setup = options(seed, trace, "lanes_audit_slow_ack");
  LinkPair pair(checks, setup);
  LaneWatch watch(pair, checks);
  int wiring[kSides][kLanes];
  bool working[kSides][kLanes];
  for (int side = 0; side < kSides; side++)
    for (int lane = 0; lane < kLanes; lane++) {
      wiring[side][lane] = pair.channel[side].lane_map[lane];
      working[side][lane] = true;
    }
  LaneView view[kSides];
  expected_lanes(wiring, working, kLanes, view);
  for (int side = 0; side < kSides; side++) watch.expect(side, view[side].tx_map, 1);
  if (!bring_up(pair, "training")) return 1;
  for (int side = 0; side < kSides; side++) set_timeout(pair, side, kStepTimeout);
  traffic(pair, 0.8, 0.9);
  pair.run_cycles(kWarmCycles);

  const int lane = int(seed % uint64_t(kLanes));
  const uint64_t eighth_lane_cycles = uint64_t(kStepTimeout / 8) * kCorePeriod / kLanePeriod;  // 694
  struct Round {
    int ack_delay;  // lane cycles
    bool left_out;
  };
  const Round rounds[] = {{int(eighth_lane_cycles / 2), false}, {int(eighth_lane_cycles * 2), true}, {6, false}};
  Counts before[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
  int last_width = kLanes;
  for (const Round& round : rounds) {
    pair.phy[0][lane].ack_delay = round.ack_delay;
    for (int side = 0; side < kSides; side++)
      for (int l = 0; l < kLanes; l++) working[side][l] = true;
    if (round.left_out) working[0][lane] = false;
    uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    expected_lanes(wiring, working, kLanes, view);
    for (int side = 0; side < kSides; side++) watch.expect(side, view[side].tx_map, trainings[side] + 1);
    std::string label = text_of("A lane %d acknowledge after %d lane cycles", lane, round.ack_delay);
    checks.note(label);
    checks.check(request_retrain(pair, 0), "RETRAIN written", "A");
    bool up = wait_retrained(pair, trainings, kUpCycles);
    checks.check(up, "up " + label, up ? "both directions trained again" : "link not up");
    if (!up) break;

    // The late acknowledge lands while the link trains or runs; nothing may follow it
    pair.run_cycles(3000);
    uint64_t after_up[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    pair.run_cycles(kWarmCycles);
    // A left-out lane whose PHY came up during the training may read locked
    // (Registers, LANE_LOCKED), so only the lanes of the width are judged
    bool all[kSides][kLanes];
    for (int side = 0; side < kSides; side++)
      for (int l = 0; l < kLanes; l++) all[side][l] = true;
    check_lanes(pair, checks, label, view, all);
    watch.report(label);
    checks.check(!pair.phy_request(0, lane), "request dropped " + label, "phy_rst_req_o low after its acknowledge");
    bool narrower = view[0].width < last_width;
    for (int side = 0; side < kSides; side++) {
      Counts now = read_counts(pair, side);
      Counts delta = difference(now, before[side]);
      checks.check(delta.valid && delta.failures == 0 && delta.down == 0 && delta.lock_losses == 0 &&
                       delta.degrades == (narrower ? 1u : 0u) && pair.monitor[side].trainings == after_up[side] &&
                       pair.monitor[side].trainings == trainings[side] + 1,
                   "counters " + label + " " + side_name(side),
                   describe(delta) + text_of(", %llu trainings; expected one training, degrades +%d and no failure",
                                             (unsigned long long)(pair.monitor[side].trainings - trainings[side]),
                                             narrower ? 1 : 0));
      before[side] = now;
    }
    last_width = view[0].width;
  }
  pair.drain(400000);
  pair.finish();
  return 0;
}

// A RETRAIN write and a fall of PHY lock on a lane of the width close together,
// swept over the core cycles around each other. They end active once, so each
// side counts exactly one retrain, and A's lock loss is counted only when the
// fall was seen while A was still active.
int test_lanes_audit_cause_race(Checks& checks, uint64_t seed, bool trace) {
  PairOptions setup = options(seed, trace, "lanes_audit_cause_race");
  LinkPair pair(checks, setup);
  LaneWatch watch(pair, checks);
  CauseBench bench(pair, checks, watch);
  for (int side = 0; side < kSides; side++) watch.expect(side, bench.view(side).tx_map, 1);
  if (!bring_up(pair, "training")) return 1;
  for (int side = 0; side < kSides; side++) set_timeout(pair, side, kStepTimeout);
  traffic(pair, 0.8, 0.9);
  pair.run_cycles(kWarmCycles);

  for (int offset = -6; offset <= 6; offset++) {
    int lane = bench.view(0).rx_map[size_t((offset + 6) % bench.view(0).width)];
    bench.begin(text_of("RETRAIN written %d cycles %s lock falls on A lane %d", offset < 0 ? -offset : offset,
                        offset < 0 ? "before" : "after", lane));
    ApbOp write;
    write.address = CLL_REG_CONTROL;
    write.write = true;
    write.wdata = CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_RETRAIN_MASK;
    write.strobe = 0x1;
    if (offset < 0) {
      pair.apb[0].submit(&write);
      pair.run_cycles(uint64_t(-offset));
      pair.phy[0][lane].lock_forced_low = true;
    } else {
      pair.phy[0][lane].lock_forced_low = true;
      pair.run_cycles(uint64_t(offset));
      pair.apb[0].submit(&write);
    }
    bool done = pair.run_until([&] { return write.done; }, 2000);
    checks.check(done && !write.error, "RETRAIN written", text_of("offset %d", offset));
    pair.run_cycles(90);
    pair.phy[0][lane].lock_forced_low = false;
    CauseBench::Expect expect[kSides];
    expect[0].lock_losses = 1;
    expect[0].lock_loss_either = true;
    bench.end(expect);
  }
  pair.drain(400000);
  pair.finish();
  return 0;
}

}  // namespace tb
