// Lane loss at each point of a retrain, and a partner back from lock with a new lane mask

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <vector>

#include "case_tests.h"
#include "cll_regs.h"
#include "register_map.h"

namespace tb {
namespace {

using namespace cases;

constexpr uint32_t kStepTimeout = 2000;  // TRAIN_TIMEOUT of these tests, core cycles
constexpr uint64_t kHangCycles = 30000;  // harness watchdog of these tests, core cycles
constexpr uint64_t kWarmCycles = 1000;
constexpr uint64_t kSettleCycles = 1500;
constexpr int kEarlyActive = 64;  // lane cycles of the sweep past the end of training
constexpr int kSweepStep = 12;    // lane cycles between loss moments

std::string text_of(const char* format, ...) __attribute__((format(printf, 1, 2)));
std::string text_of(const char* format, ...) {
  char text[600];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  return text;
}

enum Phase { kFlits, kQuiet, kLock, kConfig, kReady, kStart, kPhaseCount };
const char* const kPhaseNames[kPhaseCount] = {"flits", "quiet", "lock", "config", "ready", "start"};

// What a side sends on its transmit lanes, read as its training phase. Ready is
// TS_CONFIG with rx_ready, sent once the side has made its choice.
class SendWatch {
 public:
  void arm(uint64_t now) {
    std::fill(first_, first_ + kPhaseCount, 0);
    armed_at_ = now;
    armed_ = true;
    trained_ = false;
  }

  void word(const LaneWord& word, uint64_t now) {
    cll_ref::TsWord ts;
    Phase phase = kFlits;
    if (cll_ref::ts_parse(word.data(), &ts)) {
      if (ts.type == cll_ref::kTsLock) phase = kLock;
      if (ts.type == cll_ref::kTsConfig) phase = (ts.flags & cll_ref::kTsRxReady) ? kReady : kConfig;
      if (ts.type == cll_ref::kTsStart) phase = kStart;
      if (ts.type == cll_ref::kTsConfig) {
        config_mask = ts.rx_lane_mask;
        config_width = ts.width;
      }
    }
    if (armed_ && last_word_ && now > last_word_ + 2 * kLanePeriod && !first_[kQuiet])
      first_[kQuiet] = std::max(armed_at_, last_word_ + kLanePeriod);
    if (phase != kFlits) trained_ = true;
    if (armed_ && !first_[phase] && (phase != kFlits || trained_)) first_[phase] = now;
    last_ = phase;
    last_word_ = now;
  }

  Phase at(uint64_t now) const { return now > last_word_ + 2 * kLanePeriod ? kQuiet : last_; }
  uint64_t first(Phase phase) const { return first_[phase]; }  // ps, 0 when not seen since arm

  uint8_t config_mask = 0, config_width = 0;  // latest TS_CONFIG

 private:
  uint64_t first_[kPhaseCount] = {};
  uint64_t armed_at_ = 0, last_word_ = 0;
  Phase last_ = kFlits;
  bool armed_ = false, trained_ = false;
};

struct LossCase {
  int offset = -1;       // lane cycles from the retrain request to the loss, -1 for no loss
  int lane = 0;          // B's receive lane
  bool both = false;     // A's receive lane of the same physical lane as well
  bool zero_at_a = false;  // TRAIN_TIMEOUT and REPLAY_TIMEOUT 0 at A
};

struct Timeline {
  uint64_t first[kSides][kPhaseCount] = {};  // lane cycles after the request, 0 when not seen
  uint64_t up_cycles = 0;                     // core cycles from the request to both sides up
  bool passed = false;
};

struct Tally {
  int runs = 0, passed = 0, late = 0, hangs = 0;
};


struct Counts {
  uint32_t retrains = 0, failures = 0, down = 0, protocol = 0;
  bool valid = false;
};

Counts read_counts(LinkPair& pair, int side) {
  Counts counts;
  uint32_t transmit = 0, receive = 0;
  counts.valid = read_count(pair, side, CLL_CNT_LT_RETRAINS, &counts.retrains) &&
                 read_count(pair, side, CLL_CNT_LT_TRAIN_FAILURES, &counts.failures) &&
                 read_count(pair, side, CLL_CNT_LT_LINK_DOWN, &counts.down) &&
                 read_count(pair, side, CLL_CNT_TX_PROTOCOL_ERRORS, &transmit) &&
                 read_count(pair, side, CLL_CNT_RX_PROTOCOL_ERRORS, &receive);
  counts.protocol = transmit + receive;
  return counts;
}

std::string lanes_text(const std::vector<int>& lanes) {
  std::string text;
  for (int lane : lanes) text += (text.empty() ? "" : ",") + std::to_string(lane);
  return "(" + text + ")";
}

// Messages accepted so far at each side's slave ports, and whether all of them arrived
void count_accepted(LinkPair& pair, uint64_t counts[kSides]) {
  for (int side = 0; side < kSides; side++) {
    counts[side] = 0;
    for (int vc = 0; vc < kChannels; vc++) counts[side] += pair.board[side][vc].sent.size();
  }
}

bool all_delivered(LinkPair& pair, const uint64_t counts[kSides]) {
  for (int side = 0; side < kSides; side++) {
    uint64_t total = 0;
    for (int vc = 0; vc < kChannels; vc++) total += pair.board[side][vc].delivered;
    if (total < counts[side]) return false;
  }
  return true;
}

// Messages of both directions delivered, and a little longer for strays
bool quick_drain(LinkPair& pair, uint64_t max_cycles) {
  pair.enable_sources(false);
  auto settled = [&] {
    for (int side = 0; side < kSides; side++)
      for (int vc = 0; vc < kChannels; vc++)
        if (pair.source[side][vc].busy() || pair.board[side][vc].outstanding() > 0) return false;
    return true;
  };
  bool done = pair.run_until(settled, max_cycles);
  pair.run_cycles(1000);
  return pair.checks.check(done, "drain", done ? "every accepted message delivered" : "messages still missing");
}

// Width, lane lock and state of each side over APB against the lane rules
bool lanes_match(LinkPair& pair, const LaneView view[kSides], const bool working[kSides][kLanes],
                 std::string* detail) {
  bool ok = true;
  for (int side = 0; side < kSides; side++) {
    Status status = read_status(pair, side);
    unsigned need = 0, lost = 0;
    for (int lane : view[side].rx_map) need |= 1u << lane;
    for (int lane = 0; lane < kLanes; lane++)
      if (!working[side][lane]) lost |= 1u << lane;
    bool match = status.valid && status.state == 4 && status.width == unsigned(view[side].width) &&
                 (status.lanes_locked & need) == need && (status.lanes_locked & lost) == 0 &&
                 pair.monitor[1 - side].width() == view[side].width;
    if (view[side].width >= 2) match = match && status.reversed == view[side].reversed;
    if (!match)
      *detail += text_of("; %s %s, expected x%d receiving on %s", side_name(side).c_str(), describe(status).c_str(),
                         view[side].width, lanes_text(view[side].rx_map).c_str());
    ok = ok && match;
  }
  return ok;
}

// One retrain requested at B under traffic, with the lane lost at the case's moment
bool run_case(Checks& outer, uint64_t seed, const LossCase& loss, uint64_t allowance, Timeline* timeline,
              Tally* tally) {
  Checks checks;
  checks.quiet_passes = true;
  PairOptions setup = options(seed, false, "lane_loss_sweep");
  setup.watchdog_cycles = kHangCycles;
  std::string label =
      loss.offset < 0
          ? std::string("reference retrain")
          : text_of("loss at %d lane cycles, lane %d %s%s", loss.offset, loss.lane, loss.both ? "both ways" : "into B",
                    loss.zero_at_a ? ", A timeouts 0" : "");
  LinkPair pair(checks, setup);
  SendWatch watch[kSides];
  Phase at_loss[kSides] = {kFlits, kFlits};
  bool working[kSides][kLanes];
  int wiring[kSides][kLanes];
  for (int side = 0; side < kSides; side++)
    for (int lane = 0; lane < kLanes; lane++) {
      working[side][lane] = true;
      wiring[side][lane] = pair.channel[side].lane_map[lane];
    }

  std::string detail;
  bool up = false, in_bound = false, steady = false, hang = false;
  uint64_t up_cycles = 0, bound = 0;
  uint32_t failures_allowed[kSides] = {};
  Counts before[kSides], after[kSides];
  try {
    if (!bring_up(pair, "training")) {
      outer.check(false, label, "no first training");
      return false;
    }
    for (int side = 0; side < kSides; side++) {
      bool zero = side == 0 && loss.zero_at_a;
      bool written = write_reg(pair, side, CLL_REG_TRAIN_TIMEOUT, zero ? 0 : kStepTimeout);
      if (zero) written = write_reg(pair, side, CLL_REG_REPLAY_TIMEOUT, 0) && written;
      checks.check(written, "timeouts " + side_name(side));
    }
    traffic(pair, 0.7, 0.9);
    pair.run_cycles(kWarmCycles);
    for (int side = 0; side < kSides; side++) before[side] = read_counts(pair, side);
    uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    for (int side = 0; side < kSides; side++)
      pair.channel[side].word_hook = [&watch, side](int, const LaneWord& word, uint64_t now) {
        watch[side].word(word, now);
        return false;
      };

    bool requested =
        write_reg(pair, 1, CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_RETRAIN_MASK, 0x1);
    checks.check(requested, "retrain request");
    uint64_t request = pair.now();
    for (auto& side_watch : watch) side_watch.arm(request);

    uint64_t start = request;
    uint64_t accepted[kSides];
    count_accepted(pair, accepted);
    if (loss.offset >= 0) {
      pair.run_until([&] { return pair.now() >= request + uint64_t(loss.offset) * kLanePeriod; }, 100000);
      int into_a = pair.channel[1].lane_map[loss.lane];
      pair.channel[0].lost[loss.lane] = true;
      working[1][loss.lane] = false;
      if (loss.both) {
        pair.channel[1].lost[into_a] = true;
        working[0][into_a] = false;
      }
      for (int side = 0; side < kSides; side++) at_loss[side] = watch[side].at(pair.now());
      start = pair.now();
      count_accepted(pair, accepted);

      // A lane lost in configure or active ends the step at once, and detect leaves it
      // out after an eighth of the timeout. Lost in retrain, detect or lock, it may
      // first hold the lock step for a whole timeout, which may then fail.
      auto slow = [](Phase phase) { return phase == kQuiet || phase == kLock; };
      for (int side = 0; side < kSides; side++)
        failures_allowed[side] = (side == 1 || loss.both) && slow(at_loss[side]) ? 1 : 0;
      bool waits = failures_allowed[0] || failures_allowed[1];
      bound = allowance + kStepTimeout / 8 + (waits ? uint64_t(kStepTimeout) : 0);
    } else {
      bound = 40000;
    }

    // Up means both sides send flits on the new width and every message accepted
    // before the loss has arrived, so both receivers frame the partner's flits
    auto trained = [&] {
      if (!pair.link_up() || !all_delivered(pair, accepted)) return false;
      if (loss.offset < 0)
        return pair.monitor[0].trainings > trainings[0] && pair.monitor[1].trainings > trainings[1];
      return pair.monitor[0].width() < kLanes && pair.monitor[1].width() < kLanes;
    };
    up = pair.run_until(trained, bound);
    in_bound = up;

    if (!up) up = pair.run_until(trained, 2 * kHangCycles);
    up_cycles = (pair.now() - start) / kCorePeriod;
    if (timeline) {
      for (int side = 0; side < kSides; side++)
        for (int phase = 0; phase < kPhaseCount; phase++) {
          uint64_t seen = watch[side].first(Phase(phase));
          timeline->first[side][phase] = seen ? (seen - request) / kLanePeriod : 0;
        }
      timeline->up_cycles = up_cycles;
    }

    // Nothing retrains once the link is up on the lanes left
    uint64_t settled_trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    if (up) pair.run_cycles(kSettleCycles);
    steady = up && pair.link_up() && pair.monitor[0].trainings == settled_trainings[0] &&
             pair.monitor[1].trainings == settled_trainings[1];
    for (int side = 0; side < kSides; side++) pair.channel[side].word_hook = nullptr;
    for (int side = 0; side < kSides; side++) after[side] = read_counts(pair, side);

    // Each failed step lowers that side's cap, and the link runs at the lower of the two
    int cap = kLanes;
    for (int side = 0; side < kSides; side++) {
      int failed = int(after[side].failures - before[side].failures);
      cap = std::min(cap, kLanes >> std::min(failed, 3));
    }
    LaneView view[kSides];
    expected_lanes(wiring, working, cap, view);
    std::string lane_detail;
    bool lanes_ok = up && lanes_match(pair, view, working, &lane_detail);
    bool width_ok = view[0].width == kLanes / (loss.offset < 0 ? 1 : 2) && view[1].width == view[0].width;
    checks.check(lanes_ok && width_ok, "lanes",
                 text_of("expected x%d at a cap of x%d%s", view[0].width, cap, lane_detail.c_str()));
    for (int side = 0; side < kSides; side++) {
      uint32_t failures = after[side].failures - before[side].failures;
      uint32_t down = after[side].down - before[side].down;
      checks.check(after[side].valid && failures <= failures_allowed[side] && down == 0 &&
                       after[side].protocol == before[side].protocol,
                   "events " + side_name(side),
                   text_of("training failures +%u (at most %u), link down +%u, protocol errors +%u", failures,
                           failures_allowed[side], down, after[side].protocol - before[side].protocol));
    }
    checks.check(in_bound, "trained in bound",
                 text_of("%s after %llu core cycles, bound %llu", up ? "up" : "not up", (unsigned long long)up_cycles,
                         (unsigned long long)bound));
    checks.check(steady, "no retrain once up");
    if (up) {
      quick_drain(pair, 60000);
      pair.finish();
    }
  } catch (const TestAbort& abort) {
    hang = std::string(abort.what()).rfind("watchdog", 0) == 0;
    checks.check(false, "run", abort.what());
    if (hang) {
      pair.options.watchdog_cycles = UINT64_MAX;
      for (int side = 0; side < kSides; side++)
        detail += text_of("; %s %s, sending %s", side_name(side).c_str(), describe(read_status(pair, side)).c_str(),
                          kPhaseNames[watch[side].at(pair.now())]);
    }
  }

  std::string summary;
  if (loss.offset >= 0)
    summary = text_of("A %s, B %s at the loss; ", kPhaseNames[at_loss[0]], kPhaseNames[at_loss[1]]);
  summary += hang ? "hang (watchdog)" : up ? text_of("up after %llu cycles", (unsigned long long)up_cycles) : "not up";
  if (loss.offset >= 0) summary += text_of(" (bound %llu)", (unsigned long long)bound);
  if (up)
    summary += text_of(", x%d/x%d, failures A +%u B +%u, retrains A +%u B +%u", pair.monitor[0].width(),
                       pair.monitor[1].width(), after[0].failures - before[0].failures,
                       after[1].failures - before[1].failures, after[0].retrains - before[0].retrains,
                       after[1].retrains - before[1].retrains);
  bool passed = checks.failed() == 0 && checks.passed() > 0;
  outer.check(passed, label, summary + detail);
  if (tally) {
    tally->runs++;
    tally->passed += passed;
    tally->late += up && !in_bound;
    tally->hangs += hang || !up;
  }
  if (timeline) timeline->passed = passed;
  return passed;
}

}  // namespace

// A retrain requested at B under traffic on every channel, with one of B's receive
// lanes (or both directions of one lane) lost at moments a few lane cycles apart
// from the request to just after both sides run flits again.
int test_lane_loss_sweep(Checks& checks, uint64_t seed, bool) {
  checks.note(text_of("TRAIN_TIMEOUT %u at both ends unless set to 0, watchdog %llu core cycles", kStepTimeout,
                      (unsigned long long)kHangCycles));

  // Reference retrain without a loss, for the training window and the allowance
  Timeline reference;
  run_case(checks, seed, LossCase(), 0, &reference, nullptr);
  if (!reference.passed) return 0;
  int window = 0;
  for (int side = 0; side < kSides; side++) {
    std::string text = side_name(side) + " sends, lane cycles after the request:";
    for (int phase = 0; phase < kPhaseCount; phase++)
      text += text_of(" %s %llu", kPhaseNames[phase], (unsigned long long)reference.first[side][phase]);
    checks.note(text);
    window = std::max(window, int(reference.first[side][kFlits]));
  }
  uint64_t allowance = 2 * reference.up_cycles;
  checks.note(text_of("retrain took %llu core cycles, allowance %llu, sweep 0 to %d lane cycles in steps of %d and "
                      "around each change of phase",
                      (unsigned long long)reference.up_cycles, (unsigned long long)allowance, window + kEarlyActive,
                      kSweepStep));

  // Every few lane cycles, and one lane cycle either side of each change of phase
  std::vector<int> moments;
  for (int offset = 0; offset <= window + kEarlyActive; offset += kSweepStep) moments.push_back(offset);
  for (int side = 0; side < kSides; side++)
    for (int phase = 0; phase < kPhaseCount; phase++) {
      int seen = int(reference.first[side][phase]);
      if (!seen) continue;
      for (int offset = std::max(0, seen - 1); offset <= seen + 1; offset++) moments.push_back(offset);
    }
  std::sort(moments.begin(), moments.end());
  moments.erase(std::unique(moments.begin(), moments.end()), moments.end());

  // Lanes 3 and 0 in turn, and three kinds of loss in turn
  Tally tally;
  const int lanes[] = {kLanes - 1, 0};
  for (size_t index = 0; index < moments.size(); index++) {
    LossCase loss;
    loss.offset = moments[index];
    loss.lane = lanes[index % 2];
    loss.both = index % 3 == 1;
    loss.zero_at_a = index % 3 == 2;
    run_case(checks, seed, loss, allowance, nullptr, &tally);
  }
  checks.note(text_of("%d runs, %d passed, %d up late, %d not up", tally.runs, tally.passed, tally.late,
                      tally.hangs));
  return 0;
}

// The case of a side that chose in configure while its partner, already active,
// loses one more receive lane and comes back through lock with the same width
// byte and another lane mask. Run once with TRAIN_TIMEOUT at both ends, and once
// with TRAIN_TIMEOUT and REPLAY_TIMEOUT 0 at A, the side that waits in configure.
// B keeps its timeout in both, since its detect step needs it to leave the lost
// lane out.
int test_lane_loss_remask(Checks& checks, uint64_t seed, bool trace) {
  for (int zero = 0; zero < 2; zero++) {
    std::string variant = zero ? " (timeouts 0)" : " (timeouts on)";
    PairOptions setup = options(seed, trace, "lane_loss_remask");
    setup.watchdog_cycles = kHangCycles;
    LinkPair pair(checks, setup);
    SendWatch watch[kSides];
    TrainingTrace history(checks);
    bool hold = false, back = false, cut = false;
    uint8_t held_mask = 0, back_mask = 0, back_width = 0;
    pair.channel[0].word_hook = [&](int, const LaneWord& word, uint64_t now) {
      watch[0].word(word, now);
      history.word(0, word, now);
      return cut && cll_ref::ts_parse(word.data(), nullptr);
    };
    pair.channel[1].word_hook = [&](int, const LaneWord& word, uint64_t now) {
      watch[1].word(word, now);
      history.word(1, word, now);
      cll_ref::TsWord ts;
      if (!cll_ref::ts_parse(word.data(), &ts)) return false;
      bool ready = (ts.flags & cll_ref::kTsRxReady) != 0;
      if (ts.type == cll_ref::kTsConfig && hold) held_mask = ts.rx_lane_mask;
      if (ts.type == cll_ref::kTsLock && ts.width < kLanes) cut = false;
      if (ts.type == cll_ref::kTsConfig && back && !back_width) {
        back_mask = ts.rx_lane_mask;
        back_width = ts.width;
      }
      return hold && ready;
    };
    auto request_retrain = [&] {
      bool requested =
          write_reg(pair, 1, CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_RETRAIN_MASK, 0x1);
      for (auto& side_watch : watch) side_watch.arm(pair.now());
      return requested;
    };

    auto accepted = [&](uint64_t counts[kSides]) { count_accepted(pair, counts); };
    auto delivered = [&](const uint64_t counts[kSides]) { return all_delivered(pair, counts); };

    try {
      if (!bring_up(pair, "training" + variant)) return 1;
      bool written = write_reg(pair, 0, CLL_REG_TRAIN_TIMEOUT, kStepTimeout) &&
                     write_reg(pair, 1, CLL_REG_TRAIN_TIMEOUT, kStepTimeout);
      checks.check(written, "train timeout" + variant, text_of("TRAIN_TIMEOUT %u at both ends", kStepTimeout));
      traffic(pair, 0.7, 0.9);
      pair.run_cycles(kWarmCycles);

      // A retrain without a loss, for the allowance
      uint64_t clean_start = pair.now(), before_clean[kSides];
      uint64_t trainings_clean[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
      accepted(before_clean);
      checks.check(request_retrain(), "clean retrain request" + variant, "CONTROL.RETRAIN written at B");
      bool clean = pair.run_until(
          [&] {
            return pair.link_up() && pair.monitor[0].trainings > trainings_clean[0] &&
                   pair.monitor[1].trainings > trainings_clean[1] && delivered(before_clean);
          },
          4 * uint64_t(kStepTimeout));
      uint64_t allowance = 2 * ((pair.now() - clean_start) / kCorePeriod);
      checks.check(clean, "clean retrain" + variant,
                   text_of("up with every earlier message delivered after %llu core cycles, allowance %llu",
                           (unsigned long long)(allowance / 2), (unsigned long long)allowance));
      if (!clean) continue;
      pair.run_cycles(kWarmCycles);

      // First loss, B's receive lane 3 while active: x2 on lanes 0 to 2
      int wiring[kSides][kLanes];
      bool working[kSides][kLanes];
      for (int side = 0; side < kSides; side++)
        for (int lane = 0; lane < kLanes; lane++) {
          wiring[side][lane] = pair.channel[side].lane_map[lane];
          working[side][lane] = true;
        }
      const int first_lane = kLanes - 1;
      uint64_t first_loss = pair.now();
      uint64_t before_first[kSides];
      accepted(before_first);
      pair.channel[0].lost[first_lane] = true;
      working[1][first_lane] = false;
      bool degraded = pair.run_until(
          [&] {
            return pair.link_up() && pair.monitor[0].width() < kLanes && pair.monitor[1].width() < kLanes &&
                   delivered(before_first);
          },
          4 * uint64_t(kStepTimeout));
      LaneView view[kSides];
      expected_lanes(wiring, working, kLanes, view);
      std::string detail;
      bool lanes = degraded && lanes_match(pair, view, working, &detail);
      checks.check(lanes, "first loss" + variant,
                   text_of("B's receive lane %d lost, up after %llu core cycles at x%d%s", first_lane,
                           (unsigned long long)((pair.now() - first_loss) / kCorePeriod), view[0].width,
                           detail.c_str()));
      if (!lanes) continue;
      pair.run_cycles(kWarmCycles);

      // B's cap down to x2: in a retrain, A's training words are lost on the way to B
      // until B comes back from a failed step
      Counts start[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
      uint64_t before_cut[kSides];
      uint64_t trainings_cut[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
      accepted(before_cut);
      cut = true;
      checks.check(request_retrain(), "retrain request with A's words lost" + variant,
                   "CONTROL.RETRAIN written at B");
      bool capped = pair.run_until(
          [&] {
            return !cut && pair.link_up() && pair.monitor[0].trainings > trainings_cut[0] &&
                   pair.monitor[1].trainings > trainings_cut[1] && delivered(before_cut);
          },
          8 * uint64_t(kStepTimeout));
      cut = false;
      Counts middle[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
      uint32_t b_failures = middle[1].failures - start[1].failures;
      detail.clear();
      lanes = capped && lanes_match(pair, view, working, &detail);
      checks.check(lanes && b_failures >= 1, "B's cap lowered" + variant,
                   text_of("B's training failures +%u, up again at x%d%s", b_failures, pair.monitor[0].width(),
                           detail.c_str()));
      if (!lanes || b_failures < 1) continue;
      pair.run_cycles(kWarmCycles);

      if (zero) {
        written = write_reg(pair, 0, CLL_REG_TRAIN_TIMEOUT, 0) && write_reg(pair, 0, CLL_REG_REPLAY_TIMEOUT, 0);
        checks.check(written, "A timeouts 0", "TRAIN_TIMEOUT and REPLAY_TIMEOUT 0 at A");
      }
      Counts before[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
      uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};

      // B's words with rx_ready are lost on the way to A until B loses its next lane,
      // so A keeps its choice in configure while B goes active
      hold = true;
      checks.check(request_retrain(), "second retrain request" + variant, "CONTROL.RETRAIN written at B");
      bool split = pair.run_until(
          [&] {
            return watch[0].first(kReady) && pair.monitor[1].trainings > trainings[1] &&
                   watch[1].at(pair.now()) == kFlits;
          },
          kStepTimeout);
      checks.check(split && watch[0].at(pair.now()) == kReady, "A chose, B active" + variant,
                   text_of("A sends %s, B sends %s, B's mask 0x%02x", kPhaseNames[watch[0].at(pair.now())],
                           kPhaseNames[watch[1].at(pair.now())], held_mask));
      if (!split) continue;

      // Second loss at B, the upper receive lane of the width, and the words let through again
      const int second_lane = view[1].rx_map.back();
      uint64_t second_loss = pair.now();
      uint64_t trainings_at_loss[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
      uint64_t before_second[kSides];
      accepted(before_second);
      pair.channel[0].lost[second_lane] = true;
      working[1][second_lane] = false;
      hold = false;
      back = true;

      // B loses a lane while active, so only its detect step waits, for an eighth of the
      // timeout. One more clean retrain is allowed for the extra round through lock when
      // B starts its marker on A's words from before A's restart.
      uint64_t bound = allowance + allowance / 2 + kStepTimeout / 8;
      auto trained = [&] {
        return pair.link_up() && pair.monitor[0].trainings > trainings_at_loss[0] &&
               pair.monitor[1].trainings > trainings_at_loss[1] && delivered(before_second);
      };
      bool up = pair.run_until(trained, bound);
      uint64_t up_cycles = (pair.now() - second_loss) / kCorePeriod;
      checks.check(back_width == view[1].width && back_mask != 0 && back_mask != held_mask,
                   "partner back with the same width byte and another mask" + variant,
                   text_of("B's first TS_CONFIG after the loss: width %d, mask 0x%02x; A chose x%d, B's mask before "
                           "the loss 0x%02x",
                           back_width, back_mask, view[1].width, held_mask));
      bool late = !up && pair.run_until(trained, 2 * kHangCycles);
      up_cycles = (pair.now() - second_loss) / kCorePeriod;
      expected_lanes(wiring, working, kLanes >> 1, view);
      detail.clear();
      bool lanes_ok = (up || late) && lanes_match(pair, view, working, &detail);
      checks.check(up && lanes_ok, "trained after the partner's return" + variant,
                   text_of("%s after %llu core cycles, bound %llu, expected x%d%s",
                           up || late ? "up with every earlier message delivered" : "not up",
                           (unsigned long long)up_cycles, (unsigned long long)bound, view[0].width, detail.c_str()));

      // B retrained for the request and the lane, A for the request only, and each
      // perhaps once more for the extra round through lock
      Counts after[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
      for (int side = 0; side < kSides; side++) {
        uint32_t retrains = after[side].retrains - before[side].retrains;
        uint32_t failures = after[side].failures - before[side].failures;
        uint32_t down = after[side].down - before[side].down;
        uint32_t least = side ? 2 : 1;
        checks.check(after[side].valid && retrains >= least && retrains <= least + 1 && failures == 0 && down == 0 &&
                         after[side].protocol == before[side].protocol,
                     "events " + side_name(side) + variant,
                     text_of("retrains +%u (expected %u or %u), training failures +%u, link down +%u, protocol "
                             "errors +%u",
                             retrains, least, least + 1, failures, down, after[side].protocol - before[side].protocol));
      }
      pair.channel[0].word_hook = nullptr;
      pair.channel[1].word_hook = nullptr;
      if (!up && !late) continue;
      quick_drain(pair, 60000);
      pair.finish();
    } catch (const TestAbort& abort) {
      checks.check(false, "run" + variant, abort.what());
      if (std::string(abort.what()).rfind("watchdog", 0) == 0) {
        pair.options.watchdog_cycles = UINT64_MAX;
        for (int side = 0; side < kSides; side++)
          checks.note(side_name(side) + " " + describe(read_status(pair, side)) + ", sending " +
                      kPhaseNames[watch[side].at(pair.now())] + text_of(" at %.3f us", double(pair.now()) * 1e-6));
      }
      pair.channel[0].word_hook = nullptr;
      pair.channel[1].word_hook = nullptr;
    }
  }
  return 0;
}

}  // namespace tb
