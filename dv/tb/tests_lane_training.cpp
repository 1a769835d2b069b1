// Lane disable during lock and configure, and a PHY that withholds its reset acknowledge

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <vector>

#include "case_tests.h"
#include "cll_regs.h"
#include "register_map.h"

namespace tb {
namespace {

using namespace cases;

constexpr uint32_t kStepTimeout = 8000;  // TRAIN_TIMEOUT of these tests, core cycles
constexpr uint64_t kHangCycles = 60000;  // harness watchdog of these tests, core cycles
constexpr uint64_t kWarmCycles = 1500;
constexpr uint64_t kSettleCycles = 3000;
constexpr uint64_t kUpCycles = 20000;  // core cycles allowed from a retrain request to both sides up
constexpr int kQuietGap = 8;           // lane cycles without a word on the enabled lanes that count as quiet
constexpr int kStopBound = 64;         // lane cycles from the LANE_DISABLE write to the lanes going quiet
constexpr int kDropBound = 32;         // lane cycles from the acknowledge to the request falling
constexpr unsigned kStateLock = 2, kStateConfig = 3;

std::string text_of(const char* format, ...) __attribute__((format(printf, 1, 2)));
std::string text_of(const char* format, ...) {
  char text[600];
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

struct Counts {
  uint32_t retrains = 0, failures = 0, down = 0, lock_losses = 0, degrades = 0;
  bool valid = false;
};

Counts read_counts(LinkPair& pair, int side) {
  Counts counts;
  counts.valid = read_count(pair, side, CLL_CNT_LT_RETRAINS, &counts.retrains) &&
                 read_count(pair, side, CLL_CNT_LT_TRAIN_FAILURES, &counts.failures) &&
                 read_count(pair, side, CLL_CNT_LT_LINK_DOWN, &counts.down) &&
                 read_count(pair, side, CLL_CNT_LT_LOCK_LOSSES, &counts.lock_losses) &&
                 read_count(pair, side, CLL_CNT_LT_DEGRADES, &counts.degrades);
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
  return delta;
}

std::string describe(const Counts& delta) {
  return text_of("retrains +%u, training failures +%u, link down +%u, lock losses +%u, degrades +%u", delta.retrains,
                 delta.failures, delta.down, delta.lock_losses, delta.degrades);
}

// Width, lane lock and state of each side over APB against the lane rules. Only
// the receive lanes of the width are judged in LANE_LOCKED, because the lanes left
// out here still carry the partner's training words, and the register description
// does not say whether the aligner shows such a lane as locked.
bool lanes_match(LinkPair& pair, const LaneView view[kSides], std::string* detail) {
  bool ok = true;
  for (int side = 0; side < kSides; side++) {
    Status status = read_status(pair, side);
    unsigned need = 0;
    for (int lane : view[side].rx_map) need |= 1u << lane;
    bool match = status.valid && status.state == 4 && status.width == unsigned(view[side].width) &&
                 (status.lanes_locked & need) == need && pair.monitor[1 - side].width() == view[side].width;
    if (view[side].width >= 2) match = match && status.reversed == view[side].reversed;
    *detail += text_of("; %s %s, expected x%d receiving on %s", side_name(side).c_str(),
                       cases::describe(status).c_str(), view[side].width, lanes_text(view[side].rx_map).c_str());
    ok = ok && match;
  }
  return ok;
}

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

bool request_retrain(LinkPair& pair, int side) {
  return write_reg(pair, side, CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_RETRAIN_MASK, 0x1);
}

// One side's transmit lanes, column by column, judged against the rules for a lane
// disabled during lock or configure. Before the write only the training phase is
// followed. After it the enabled lanes must go quiet, the next lock and configure
// must carry on the disabled lane the same training words as on the enabled lanes,
// and from the first flit on the disabled lane and the lanes outside the width must
// send nothing.
class DisabledLaneWatch {
 public:
  DisabledLaneWatch(int disabled, const std::vector<int>& width_lanes) : lane_(disabled) {
    for (int lane = 0; lane < kLanes; lane++) in_width_[lane] = false;
    for (int lane : width_lanes) in_width_[lane] = true;
    reference_ = disabled == 0 ? 1 : 0;
  }

  void arm(uint64_t now) {
    armed_at_ = now;
    first_lock = first_config = first_ready = 0;
  }

  void disable_written(uint64_t now) {
    flush();
    written_at = now;
    stage_ = Stage::kDraining;
  }

  void word(int lane, const LaneWord& word, uint64_t now) {
    if (now != column_time_) {
      flush();
      column_time_ = now;
      column_mask_ = 0;
    }
    column_mask_ |= 1u << lane;
    column_[lane] = word;
  }

  void flush() {
    if (!column_mask_) return;
    column(column_time_, column_mask_);
    column_mask_ = 0;
  }

  // The enabled lanes have sent nothing for a while
  bool quiet(uint64_t now) const { return last_enabled_ && now > last_enabled_ + kQuietGap * kLanePeriod; }

  uint64_t first_lock = 0, first_config = 0, first_ready = 0;  // ps, since arm
  uint64_t written_at = 0, quiet_at = 0, trained_at = 0, active_at = 0;
  int rounds = 0;  // trainings after the write, each started by a quiet gap
  std::vector<std::string> types_before_quiet;
  uint64_t checked_columns = 0, lock_columns = 0, config_columns = 0;
  uint64_t bad_columns = 0;  // training column on the enabled lanes without the same word on the disabled lane
  uint64_t sent_alone = 0;   // disabled lane words while every enabled lane was quiet
  uint64_t start_words = 0;  // TS_START on the disabled lane in the training after the write
  uint64_t silenced_words = 0, outside_words = 0;
  std::string first_bad;
  int own_cap = 0;          // least width byte of the side's TS_CONFIG without rx_ready after the write
  bool mask_has_lane = false;
  uint8_t config_mask = 0;  // rx_lane_mask of the side's latest TS_CONFIG after the write

 private:
  enum class Stage { kBefore, kDraining, kTraining, kActive };

  void note_bad(const std::string& text) {
    bad_columns++;
    if (first_bad.empty()) first_bad = text;
  }

  void column(uint64_t now, unsigned mask) {
    unsigned enabled_mask = mask & ~(1u << lane_);
    bool has_lane = (mask >> lane_) & 1;
    bool gap = last_enabled_ && now > last_enabled_ + kQuietGap * kLanePeriod;

    cll_ref::TsWord ts[kLanes];
    bool parsed[kLanes] = {};
    bool any_flit = false;
    for (int lane = 0; lane < kLanes; lane++) {
      if (!((mask >> lane) & 1)) continue;
      parsed[lane] = cll_ref::ts_parse(column_[lane].data(), &ts[lane]);
      any_flit = any_flit || !parsed[lane];
    }

    // Training phase for timing the write
    if (armed_at_ && enabled_mask && parsed[reference_]) {
      const cll_ref::TsWord& word = ts[reference_];
      if (word.type == cll_ref::kTsLock && !first_lock) first_lock = now;
      if (word.type == cll_ref::kTsConfig && !first_config) first_config = now;
      if (word.type == cll_ref::kTsConfig && (word.flags & cll_ref::kTsRxReady) && !first_ready) first_ready = now;
    }

    if (stage_ != Stage::kBefore) {
      if (!enabled_mask && has_lane) sent_alone++;
      if (silenced_ && has_lane) silenced_words++;
    }

    if (stage_ == Stage::kDraining) {
      if (gap) {
        quiet_at = last_enabled_ + kLanePeriod;
        stage_ = Stage::kTraining;
        rounds = 1;
        trained_at = now;
      } else if (enabled_mask) {
        std::string type = any_flit ? "flit" : parsed[reference_] ? std::to_string(ts[reference_].type) : "?";
        if (types_before_quiet.empty() || types_before_quiet.back() != type) types_before_quiet.push_back(type);
      }
    } else if (stage_ == Stage::kActive && gap) {
      stage_ = Stage::kTraining;
      rounds++;
    } else if (stage_ == Stage::kTraining && gap) {
      rounds++;
    }

    if (stage_ == Stage::kTraining && enabled_mask) {
      if (any_flit) {
        stage_ = Stage::kActive;
        if (!active_at) active_at = now;
        silenced_ = true;
        if (has_lane) silenced_words++;
      } else if (parsed[reference_]) {
        training_column(now, mask, ts, parsed);
      }
    }

    if (stage_ == Stage::kActive)
      for (int lane = 0; lane < kLanes; lane++)
        if (lane != lane_ && !in_width_[lane] && ((mask >> lane) & 1)) outside_words++;

    if (enabled_mask) last_enabled_ = now;
  }

  void training_column(uint64_t now, unsigned mask, const cll_ref::TsWord ts[kLanes], const bool parsed[kLanes]) {
    const cll_ref::TsWord& reference = ts[reference_];
    if (reference.type == cll_ref::kTsConfig) {
      config_mask = reference.rx_lane_mask;
      mask_has_lane = mask_has_lane || ((reference.rx_lane_mask >> lane_) & 1);
      if (!(reference.flags & cll_ref::kTsRxReady))
        own_cap = own_cap ? std::min(own_cap, int(reference.width)) : int(reference.width);
    }
    bool has_lane = (mask >> lane_) & 1;
    if (silenced_) return;  // a lane once silenced sends nothing, counted above
    if (reference.type == cll_ref::kTsStart) {
      start_words += has_lane && parsed[lane_] && ts[lane_].type == cll_ref::kTsStart;
      return;
    }
    checked_columns++;
    lock_columns += reference.type == cll_ref::kTsLock;
    config_columns += reference.type == cll_ref::kTsConfig;
    double at = double(now) * 1e-6;
    if (!has_lane) {
      note_bad(text_of("%.3f us: lane %d idle in a column of type %d, index %u", at, lane_, reference.type,
                       reference.index));
      return;
    }
    if (!parsed[lane_]) {
      note_bad(text_of("%.3f us: lane %d carries no valid training word in a column of type %d", at, lane_,
                       reference.type));
      return;
    }
    const cll_ref::TsWord& word = ts[lane_];
    bool same = word.type == reference.type && word.index == reference.index && word.flags == reference.flags &&
                word.rx_lane_mask == reference.rx_lane_mask && word.width == reference.width &&
                word.expected_seq == reference.expected_seq && word.lane == lane_;
    if (!same)
      note_bad(text_of("%.3f us: lane %d sends type %d, lane field %d, index %u, flags 0x%x, mask 0x%02x, width %d "
                       "against type %d, index %u, flags 0x%x, mask 0x%02x, width %d on lane %d",
                       at, lane_, word.type, word.lane, word.index, word.flags, word.rx_lane_mask, word.width,
                       reference.type, reference.index, reference.flags, reference.rx_lane_mask, reference.width,
                       reference_));
  }

  int lane_;
  int reference_;
  bool in_width_[kLanes];
  Stage stage_ = Stage::kBefore;
  bool silenced_ = false;
  uint64_t armed_at_ = 0;
  uint64_t column_time_ = 0;
  unsigned column_mask_ = 0;
  LaneWord column_[kLanes] = {};
  uint64_t last_enabled_ = 0;
};

// Least width byte of one side's TS_CONFIG words without rx_ready, that is its cap
struct CapWatch {
  bool armed = false;
  int cap = 0;
  void word(const LaneWord& word) {
    cll_ref::TsWord ts;
    if (!armed || !cll_ref::ts_parse(word.data(), &ts)) return;
    if (ts.type == cll_ref::kTsConfig && !(ts.flags & cll_ref::kTsRxReady))
      cap = cap ? std::min(cap, int(ts.width)) : int(ts.width);
  }
};

enum class DisableMoment { kLock, kConfig, kReady };

// A retrain under traffic, and A's lane written into LANE_DISABLE at the moment
// given, while A is in lock, in configure before its choice, or in configure after
// its choice
void run_disable(Checks& checks, uint64_t seed, bool trace, DisableMoment moment, const std::string& name) {
  const char* where = moment == DisableMoment::kLock     ? "lock"
                      : moment == DisableMoment::kConfig ? "configure before A's choice"
                                                         : "configure after A's choice";
  const std::string variant = std::string(" (") + where + ")";
  const int disabled = int(seed % uint64_t(kLanes));
  PairOptions setup = options(seed, trace, name);
  setup.watchdog_cycles = kHangCycles;
  LinkPair pair(checks, setup);

  // A stops receiving on the lane, so it leaves A's mask and neither side can use it
  int wiring[kSides][kLanes];
  bool working[kSides][kLanes];
  for (int side = 0; side < kSides; side++)
    for (int lane = 0; lane < kLanes; lane++) {
      wiring[side][lane] = pair.channel[side].lane_map[lane];
      working[side][lane] = true;
    }
  working[0][disabled] = false;
  LaneView view[kSides];
  expected_lanes(wiring, working, kLanes, view);
  checks.note(text_of("lane %d disabled at A in %s, expecting x%d, A sends on %s, B on %s", disabled, where,
                      view[0].width, lanes_text(view[0].tx_map).c_str(), lanes_text(view[1].tx_map).c_str()));

  DisabledLaneWatch watch(disabled, view[0].tx_map);
  CapWatch partner_cap;
  try {
    if (!bring_up(pair, "training" + variant)) return;
    bool written = write_reg(pair, 0, CLL_REG_TRAIN_TIMEOUT, kStepTimeout) &&
                   write_reg(pair, 1, CLL_REG_TRAIN_TIMEOUT, kStepTimeout);
    checks.check(written, "train timeout" + variant, text_of("TRAIN_TIMEOUT %u at both ends", kStepTimeout));
    traffic(pair, 0.8, 0.9);
    pair.run_cycles(kWarmCycles);

    // Before A's choice, the retrain is requested at B and A's words to B are lost
    // from the request until the write, so that B stays in lock and sends no
    // TS_CONFIG for A to choose from
    TrainingTrace history(checks);
    bool lose_to_b = false;
    pair.channel[0].word_hook = [&](int lane, const LaneWord& word, uint64_t now) {
      watch.word(lane, word, now);
      if (std::getenv("TB_HISTORY")) history.word(0, word, now);
      return lose_to_b;
    };
    pair.channel[1].word_hook = [&](int, const LaneWord& word, uint64_t now) {
      partner_cap.word(word);
      if (std::getenv("TB_HISTORY")) history.word(1, word, now);
      return false;
    };

    Counts before[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
    watch.arm(pair.now());
    int requester = moment == DisableMoment::kConfig ? 1 : 0;
    lose_to_b = moment == DisableMoment::kConfig;
    checks.check(request_retrain(pair, requester), "retrain request" + variant,
                 "CONTROL.RETRAIN written at " + side_name(requester));

    // The write follows the first word of the chosen phase on A's lanes
    uint64_t* seen = moment == DisableMoment::kLock     ? &watch.first_lock
                     : moment == DisableMoment::kConfig ? &watch.first_config
                                                        : &watch.first_ready;
    bool reached = pair.run_until(
        [&] {
          watch.flush();
          return *seen != 0;
        },
        kUpCycles);
    if (moment == DisableMoment::kConfig) pair.run_cycles(20);
    bool chosen = watch.first_ready != 0;
    Status status = read_status(pair, 0);
    unsigned want_state = moment == DisableMoment::kLock ? kStateLock : kStateConfig;
    bool in_state = reached && status.valid && status.state == want_state &&
                    (moment != DisableMoment::kConfig || !chosen);
    checks.check(in_state, "A in " + std::string(where),
                 reached ? "STATUS before the write: " + cases::describe(status) +
                               (chosen ? ", A's rx_ready seen" : ", A's rx_ready not seen")
                         : "phase not seen on A's lanes");
    if (!in_state) return;
    uint64_t resets[kLanes];
    for (int lane = 0; lane < kLanes; lane++) resets[lane] = pair.phy[0][lane].resets;
    uint64_t accepted[kSides];
    count_accepted(pair, accepted);
    uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    partner_cap.armed = true;
    bool disabled_written =
        write_reg(pair, 0, CLL_REG_CONTROL, uint32_t(1u << disabled) << CLL_CONTROL_LANE_DISABLE_SHIFT, 0x2);
    watch.disable_written(pair.now());
    lose_to_b = false;
    uint32_t control = 0;
    bool control_read = read_reg(pair, 0, CLL_REG_CONTROL, &control);
    uint32_t disable_bits = (control & CLL_CONTROL_LANE_DISABLE_MASK) >> CLL_CONTROL_LANE_DISABLE_SHIFT;
    checks.check(disabled_written && control_read && disable_bits == (1u << disabled) &&
                     (control & CLL_CONTROL_LINK_ENABLE_MASK),
                 "LANE_DISABLE written" + variant, "CONTROL reads " + hex(control));

    // Up on the lanes left, with every message accepted before the write delivered
    auto trained = [&] {
      watch.flush();
      return pair.link_up() && pair.monitor[0].trainings > trainings[0] && pair.monitor[1].trainings > trainings[1] &&
             pair.monitor[0].width() < kLanes && pair.monitor[1].width() < kLanes && all_delivered(pair, accepted);
    };
    uint64_t write_time = watch.written_at;
    bool up = pair.run_until(trained, kUpCycles);
    uint64_t up_cycles = (pair.now() - write_time) / kCorePeriod;
    std::string detail;
    bool lanes_ok = up && lanes_match(pair, view, &detail);
    checks.check(up && lanes_ok && up_cycles < kStepTimeout, "up without the lane" + variant,
                 text_of("%s %llu core cycles after the write (bound %u, TRAIN_TIMEOUT)%s", up ? "up" : "not up",
                         (unsigned long long)up_cycles, kStepTimeout, detail.c_str()));
    if (!up) return;

    // Nothing retrains once up
    uint64_t settled[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    pair.run_until(
        [&] {
          watch.flush();
          return false;
        },
        kSettleCycles);
    watch.flush();
    checks.check(pair.link_up() && pair.monitor[0].trainings == settled[0] && pair.monitor[1].trainings == settled[1],
                 "no retrain once up" + variant,
                 text_of("%llu core cycles", (unsigned long long)kSettleCycles));

    // A stops at once, with no flit before it goes quiet
    uint64_t stop_lanes = watch.quiet_at > write_time ? (watch.quiet_at - write_time) / kLanePeriod : 0;
    std::string types;
    bool flit = false;
    for (const auto& type : watch.types_before_quiet) {
      types += (types.empty() ? "" : ",") + type;
      flit = flit || type == "flit";
    }
    checks.check(watch.quiet_at != 0 && stop_lanes <= uint64_t(kStopBound) && !flit,
                 "A stops training at once" + variant,
                 text_of("enabled lanes quiet %llu lane cycles after the write (bound %d), word types sent before "
                         "that: %s",
                         (unsigned long long)stop_lanes, kStopBound, types.empty() ? "none" : types.c_str()));
    checks.check(watch.sent_alone == 0, "nothing sent in retrain and detect" + variant,
                 text_of("%llu words on lane %d while the enabled lanes were quiet",
                         (unsigned long long)watch.sent_alone, disabled));

    // Detect asks for a reset of the enabled lanes only
    std::string requests;
    bool requests_ok = true;
    for (int lane = 0; lane < kLanes; lane++) {
      uint64_t count = pair.phy[0][lane].resets - resets[lane];
      requests += text_of(" %llu", (unsigned long long)count);
      requests_ok = requests_ok && (lane == disabled ? count == 0 : count >= 1);
    }
    checks.check(requests_ok, "PHY reset requests" + variant,
                 text_of("A's requests per lane after the write:%s, expected none on lane %d", requests.c_str(),
                         disabled));

    // Training words on the disabled lane as on the enabled lanes until active, then nothing
    checks.check(watch.checked_columns > 0 && watch.lock_columns > 0 && watch.config_columns > 0 &&
                     watch.bad_columns == 0,
                 "training words on the disabled lane" + variant,
                 text_of("%llu TS_LOCK and %llu TS_CONFIG columns after the write, %llu without the same word on "
                         "lane %d%s%s",
                         (unsigned long long)watch.lock_columns, (unsigned long long)watch.config_columns,
                         (unsigned long long)watch.bad_columns, disabled, watch.first_bad.empty() ? "" : ", first ",
                         watch.first_bad.c_str()));
    checks.check(watch.active_at != 0 && watch.silenced_words == 0 && watch.outside_words == 0,
                 "quiet from active on" + variant,
                 text_of("%llu words on lane %d and %llu on other lanes outside the width after A's first flit; "
                         "%llu TS_START words on lane %d in the training (not judged)",
                         (unsigned long long)watch.silenced_words, disabled, (unsigned long long)watch.outside_words,
                         (unsigned long long)watch.start_words, disabled));

    // The partner sees the new mask, and neither side lowers its cap
    checks.check(watch.config_mask != 0 && !watch.mask_has_lane, "A's mask without the lane" + variant,
                 text_of("A's latest rx_lane_mask 0x%02x", watch.config_mask));
    checks.check((watch.own_cap == 0 || watch.own_cap == kLanes) && (partner_cap.cap == 0 || partner_cap.cap == kLanes),
                 "no lower cap in training words" + variant,
                 text_of("least width byte of TS_CONFIG without rx_ready after the write: A %d, B %d (0 when none "
                         "was sent), expected %d",
                         watch.own_cap, partner_cap.cap, kLanes));

    // The write counts no event of its own. Both sides retrain for the request, and
    // further retrains from active are allowed, because a side may start its marker on
    // words the other sent before going back through lock.
    Counts after[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
    for (int side = 0; side < kSides; side++) {
      Counts delta = difference(after[side], before[side]);
      bool ok = delta.valid && delta.failures == 0 && delta.down == 0 && delta.degrades == 1 &&
                delta.retrains >= 1 && (side == 1 || delta.lock_losses == 0);
      checks.check(ok, "events " + side_name(side) + variant,
                   describe(delta) + text_of(", expected no failure, no link down, one degrade, a retrain%s",
                                             side ? "" : ", no lock loss"));
    }
    checks.note(text_of("A trained %d time(s) after the write, first flit %.3f us after it", watch.rounds,
                        double(watch.active_at - write_time) * 1e-6));

    pair.channel[0].word_hook = nullptr;
    pair.channel[1].word_hook = nullptr;

    // Both caps kept: with the bit cleared, the next detect brings the link back to full width
    working[0][disabled] = true;
    LaneView full[kSides];
    expected_lanes(wiring, working, kLanes, full);
    bool cleared = write_reg(pair, 0, CLL_REG_CONTROL, 0, 0x2);
    pair.run_cycles(kWarmCycles);
    uint64_t before_full[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    count_accepted(pair, accepted);
    bool requested = cleared && request_retrain(pair, 0);
    bool wide = requested && pair.run_until(
                                 [&] {
                                   return pair.link_up() && pair.monitor[0].trainings > before_full[0] &&
                                          pair.monitor[1].trainings > before_full[1] && all_delivered(pair, accepted);
                                 },
                                 kUpCycles);
    detail.clear();
    wide = wide && lanes_match(pair, full, &detail);
    checks.check(wide, "full width after the bit is cleared" + variant,
                 text_of("LANE_DISABLE cleared in active and a retrain requested at A: %s%s",
                         wide ? "up" : "not up at the width expected", detail.c_str()));

    pair.drain(100000);
    pair.finish();
  } catch (const TestAbort& abort) {
    checks.check(false, "run" + variant, abort.what());
    pair.options.watchdog_cycles = UINT64_MAX;
    pair.channel[0].word_hook = nullptr;
    pair.channel[1].word_hook = nullptr;
    for (int side = 0; side < kSides; side++)
      checks.note(side_name(side) + " " + cases::describe(read_status(pair, side)));
  }
}

// phy_rst_req_o and phy_rst_ack_i of one lane, seen at every simulation step
struct RequestWatch {
  bool level = false;
  bool ack_seen = false;
  uint64_t ack_at = 0, rose_at = 0, fell_at = 0;
  int rises = 0, falls = 0, early_falls = 0;
  uint64_t last_drop = 0;  // ps from the acknowledge to the fall

  void sample(bool request, bool ack, uint64_t now) {
    if (request && ack && !ack_seen) {
      ack_seen = true;
      ack_at = now;
    }
    if (request && !level) {
      rises++;
      rose_at = now;
      ack_seen = false;
    }
    if (!request && level) {
      falls++;
      fell_at = now;
      if (!ack_seen)
        early_falls++;
      else
        last_drop = now - ack_at;
      ack_seen = false;
    }
    level = request;
  }
};

}  // namespace

int test_disable_in_lock(Checks& checks, uint64_t seed, bool trace) {
  run_disable(checks, seed, trace, DisableMoment::kLock, "disable_in_lock");
  return 0;
}

int test_disable_in_configure(Checks& checks, uint64_t seed, bool trace) {
  run_disable(checks, seed, trace, DisableMoment::kConfig, "disable_in_configure");
  return 0;
}

int test_disable_in_configure_ready(Checks& checks, uint64_t seed, bool trace) {
  run_disable(checks, seed, trace, DisableMoment::kReady, "disable_in_configure_ready");
  return 0;
}

// A's PHY withholds the reset acknowledge of its last lane in a retrain under
// traffic. The link must come up without it once an eighth of TRAIN_TIMEOUT has
// passed in detect, with the request held, the late acknowledge must drop the
// request and change nothing else, and the next detect must take the lane back.
// Then the acknowledge is withheld again and a second retrain starts while the
// request is still pending, with the acknowledge given as that detect begins.
int test_reset_ack_withheld(Checks& checks, uint64_t seed, bool trace) {
  const int held = kLanes - 1;
  PairOptions setup = options(seed, trace, "reset_ack_withheld");
  setup.watchdog_cycles = kHangCycles;
  LinkPair pair(checks, setup);

  int wiring[kSides][kLanes];
  bool working[kSides][kLanes];
  for (int side = 0; side < kSides; side++)
    for (int lane = 0; lane < kLanes; lane++) {
      wiring[side][lane] = pair.channel[side].lane_map[lane];
      working[side][lane] = true;
    }
  LaneView full[kSides], narrow[kSides];
  expected_lanes(wiring, working, kLanes, full);
  working[0][held] = false;
  expected_lanes(wiring, working, kLanes, narrow);

  RequestWatch request[kLanes];
  uint64_t first_lock = 0;
  bool lock_armed = false;
  pair.channel[0].word_hook = [&](int, const LaneWord& word, uint64_t now) {
    cll_ref::TsWord ts;
    if (lock_armed && !first_lock && cll_ref::ts_parse(word.data(), &ts) && ts.type == cll_ref::kTsLock)
      first_lock = now;
    return false;
  };
  auto watch_requests = [&] {
    for (int lane = 0; lane < kLanes; lane++)
      request[lane].sample(pair.phy_request(0, lane), pair.phy[0][lane].ack, pair.now());
  };
  auto run_watching = [&](const std::function<bool()>& done, uint64_t cycles) {
    return pair.run_until(
        [&] {
          watch_requests();
          return done();
        },
        cycles);
  };
  auto idle = [] { return false; };

  // Detect starts with the requests of the enabled lanes, and lock with A's first TS_LOCK
  struct Training {
    uint64_t detect_at = 0, lock_at = 0, up_cycles = 0;
    bool up = false;
  };
  auto retrain = [&](int width, const std::function<void()>& at_detect) {
    Training result;
    int rises = request[0].rises;
    uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    uint64_t accepted[kSides];
    count_accepted(pair, accepted);
    first_lock = 0;
    lock_armed = true;
    uint64_t start = pair.now();
    checks.check(request_retrain(pair, 0), "retrain request", "CONTROL.RETRAIN written at A");
    bool detect = run_watching([&] { return request[0].rises > rises; }, kUpCycles);
    result.detect_at = request[0].rose_at;
    if (detect && at_detect) at_detect();
    result.up = detect && run_watching(
                              [&] {
                                return pair.link_up() && pair.monitor[0].trainings > trainings[0] &&
                                       pair.monitor[1].trainings > trainings[1] && pair.monitor[0].width() == width &&
                                       pair.monitor[1].width() == width && all_delivered(pair, accepted);
                              },
                              kUpCycles);
    result.lock_at = first_lock;
    lock_armed = false;
    result.up_cycles = (pair.now() - start) / kCorePeriod;
    return result;
  };
  auto lock_delay = [](const Training& training) {
    return training.lock_at > training.detect_at ? (training.lock_at - training.detect_at) / kCorePeriod : 0;
  };
  auto check_lanes = [&](const std::string& label, const LaneView view[kSides]) {
    std::string detail;
    bool ok = lanes_match(pair, view, &detail);
    checks.check(ok, label, text_of("expected x%d%s", view[0].width, detail.c_str()));
  };
  auto steady = [&](const std::string& label, uint64_t cycles) {
    uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    int width = pair.monitor[0].width();
    run_watching(idle, cycles);
    checks.check(pair.link_up() && pair.monitor[0].trainings == trainings[0] &&
                     pair.monitor[1].trainings == trainings[1] && pair.monitor[0].width() == width,
                 label, text_of("no retrain and x%d for %llu core cycles", width, (unsigned long long)cycles));
  };

  try {
    if (!bring_up(pair, "training")) return 1;
    bool written = write_reg(pair, 0, CLL_REG_TRAIN_TIMEOUT, kStepTimeout) &&
                   write_reg(pair, 1, CLL_REG_TRAIN_TIMEOUT, kStepTimeout);
    checks.check(written, "train timeout", text_of("TRAIN_TIMEOUT %u at both ends", kStepTimeout));
    traffic(pair, 0.8, 0.9);
    run_watching(idle, kWarmCycles);
    Counts start[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};

    // Withheld: lock after an eighth of the timeout, on the other lanes
    pair.phy[0][held].ack_withheld = true;
    int held_rises = request[held].rises, held_falls = request[held].falls;
    Training first = retrain(narrow[0].width, nullptr);
    uint64_t waited = lock_delay(first);
    checks.check(first.up && first.lock_at != 0 && waited + 16 >= kStepTimeout / 8 && waited <= kStepTimeout / 8 + 160,
                 "detect waits an eighth of the timeout",
                 text_of("%s; A's first TS_LOCK %llu core cycles after detect's first request, expected %u (-16, "
                         "+160)",
                         first.up ? "up" : "not up", (unsigned long long)waited, kStepTimeout / 8));
    if (!first.up) return 0;
    check_lanes("narrower without the lane", narrow);
    steady("no retrain while the request waits", kSettleCycles);
    checks.check(request[held].level && request[held].rises == held_rises + 1 && request[held].falls == held_falls,
                 "request held in active",
                 text_of("phy_rst_req_o[%d] %s, rose %d time(s) and fell %d time(s) since the retrain", held,
                         request[held].level ? "high" : "low", request[held].rises - held_rises,
                         request[held].falls - held_falls));

    // A late acknowledge drops the request and changes nothing else
    int other_rises = 0;
    for (int lane = 0; lane < held; lane++) other_rises += request[lane].rises;
    pair.phy[0][held].ack_withheld = false;
    run_watching([&] { return !request[held].level; }, 2000);
    checks.check(!request[held].level && request[held].early_falls == 0 &&
                     request[held].last_drop <= uint64_t(kDropBound) * kLanePeriod,
                 "late acknowledge drops the request",
                 text_of("phy_rst_req_o[%d] %s, %llu lane cycles after the acknowledge (bound %d)", held,
                         request[held].level ? "still high" : "fell",
                         (unsigned long long)(request[held].last_drop / kLanePeriod), kDropBound));
    steady("nothing else on the late acknowledge", kSettleCycles);
    int rises_after = 0;
    for (int lane = 0; lane < held; lane++) rises_after += request[lane].rises;
    checks.check(rises_after == other_rises && !request[held].level, "no request until the next detect",
                 text_of("%d new requests on the other lanes, phy_rst_req_o[%d] %s", rises_after - other_rises, held,
                         request[held].level ? "high" : "low"));

    // The next detect takes the lane back
    Training back = retrain(full[0].width, nullptr);
    checks.check(back.up && lock_delay(back) < kStepTimeout / 8, "next detect takes the lane back",
                 text_of("%s, A's first TS_LOCK %llu core cycles after detect's first request",
                         back.up ? "up" : "not up", (unsigned long long)lock_delay(back)));
    if (!back.up) return 0;
    check_lanes("full width again", full);
    run_watching(idle, kWarmCycles);

    // Withheld again, then a detect that begins with the request still pending
    pair.phy[0][held].ack_withheld = true;
    Training again = retrain(narrow[0].width, nullptr);
    checks.check(again.up, "narrower again", text_of("up after %llu core cycles", (unsigned long long)again.up_cycles));
    if (!again.up) return 0;
    run_watching(idle, kWarmCycles);
    held_rises = request[held].rises;
    held_falls = request[held].falls;
    bool high_at_detect = false;
    Training pending = retrain(full[0].width, [&] {
      high_at_detect = request[held].level;
      pair.phy[0][held].ack_withheld = false;
    });
    checks.check(high_at_detect && request[held].rises == held_rises && request[held].falls == held_falls + 1 &&
                     request[held].early_falls == 0,
                 "no second request while one is pending",
                 text_of("phy_rst_req_o[%d] %s as detect began, then rose %d time(s) and fell %d time(s)", held,
                         high_at_detect ? "high" : "low", request[held].rises - held_rises,
                         request[held].falls - held_falls));
    checks.check(pending.up && lock_delay(pending) < kStepTimeout / 8, "pending lane taken in the same detect",
                 text_of("%s, A's first TS_LOCK %llu core cycles after detect's first request",
                         pending.up ? "up" : "not up", (unsigned long long)lock_delay(pending)));
    if (!pending.up) return 0;
    check_lanes("full width after the pending request", full);
    steady("steady at full width", kSettleCycles);

    // A lane that is not up is left out without a training failure
    Counts end[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
    for (int side = 0; side < kSides; side++) {
      Counts delta = difference(end[side], start[side]);
      checks.check(delta.valid && delta.failures == 0 && delta.down == 0 && delta.degrades == 2,
                   "events " + side_name(side),
                   describe(delta) + ", expected no failure, no link down and two degrades");
    }
    uint64_t early = 0;
    for (const auto& lane : request) early += uint64_t(lane.early_falls);
    checks.check(early == 0, "no request withdrawn early",
                 text_of("%llu falls before an acknowledge on A's lanes", (unsigned long long)early));

    pair.channel[0].word_hook = nullptr;
    pair.drain(100000);
    pair.finish();
  } catch (const TestAbort& abort) {
    checks.check(false, "run", abort.what());
    pair.options.watchdog_cycles = UINT64_MAX;
    pair.channel[0].word_hook = nullptr;
    for (int side = 0; side < kSides; side++)
      checks.note(side_name(side) + " " + cases::describe(read_status(pair, side)));
  }
  return 0;
}

}  // namespace tb
