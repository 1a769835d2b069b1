// Lane disable at each training step, left-out lanes and a withheld PHY reset acknowledge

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
// the receive lanes of the width are judged in LANE_LOCKED here, and locked_match
// judges the whole field.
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

// One side's transmit lanes, column by column, judged against the rules for a
// disabled lane. Before the write only the training phase is followed. After a
// write in lock or configure the enabled lanes must go quiet, the next lock and
// configure must carry on the disabled lane the same training words as on the
// enabled lanes, and from the first flit on the disabled lane and the lanes outside
// the width must send nothing. A lane disabled in detect or active is silent, and
// only its words are counted.
class DisabledLaneWatch {
 public:
  DisabledLaneWatch(int disabled, const std::vector<int>& width_lanes, bool silent)
      : lane_(disabled), silent_(silent) {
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
  uint64_t lane_words = 0;  // disabled lane words after the write
  uint64_t late_words = 0;  // of those, later than kStopBound lane cycles after it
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
      lane_words += has_lane;
      late_words += has_lane && now > written_at + kStopBound * kLanePeriod;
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
    if (silenced_ || silent_) return;  // a silent lane sends nothing, counted above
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
  bool silent_;  // disabled outside lock and configure, so nothing at all is sent on it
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

// The partner's transmit lanes from the write on. A side that restarts its configure
// step sends TS_CONFIG without rx_ready again, and neither TS_LOCK nor a quiet gap
// before its first flit, since it does not go back through lock.
struct RestartWatch {
  uint64_t armed_at = 0, last_word = 0, first_flit = 0;  // ps
  bool ready_cleared = false, lock_seen = false, gap_seen = false;

  void arm(uint64_t now) {
    armed_at = now;
    last_word = now;
  }

  void word(const LaneWord& word, uint64_t now) {
    if (!armed_at || first_flit) return;
    if (now > last_word + kQuietGap * kLanePeriod) gap_seen = true;
    last_word = now;
    cll_ref::TsWord ts;
    if (!cll_ref::ts_parse(word.data(), &ts)) {
      first_flit = now;
      return;
    }
    if (ts.type == cll_ref::kTsLock) lock_seen = true;
    if (ts.type == cll_ref::kTsConfig && !(ts.flags & cll_ref::kTsRxReady)) ready_cleared = true;
  }
};

// STATUS.LANE_LOCKED of both sides against the lanes that carried the partner's
// training words since the aligner last restarted
bool locked_match(LinkPair& pair, const unsigned want[kSides], std::string* detail) {
  bool ok = true;
  for (int side = 0; side < kSides; side++) {
    Status status = read_status(pair, side);
    *detail += text_of("; %s LANE_LOCKED 0x%02x, expected 0x%02x", side_name(side).c_str(), status.lanes_locked,
                       want[side]);
    ok = ok && status.valid && status.lanes_locked == want[side];
  }
  return ok;
}

enum class DisableMoment { kDetect, kLock, kConfig, kReady, kActive };

// One LANE_DISABLE write around a retrain under traffic. The side that writes the
// bit is S and its partner P. With partner_chose, S is in configure before its
// choice while P has chosen. A strict case also judges the whole LANE_LOCKED field
// and the retrain count of S.
struct DisableCase {
  std::string name;
  DisableMoment moment = DisableMoment::kLock;
  int side = 0;
  int lane = 0;
  bool partner_chose = false;
  bool strict = false;
};

void run_disable(Checks& checks, uint64_t seed, bool trace, const DisableCase& run) {
  const int own = run.side, partner = 1 - run.side;
  const std::string own_name = side_name(own), partner_name = side_name(partner);
  const DisableMoment moment = run.moment;
  const bool silent = moment == DisableMoment::kDetect || moment == DisableMoment::kActive;
  std::string where;
  switch (moment) {
    case DisableMoment::kDetect:
      where = "detect";
      break;
    case DisableMoment::kLock:
      where = "lock";
      break;
    case DisableMoment::kConfig:
      where = run.partner_chose ? "configure at " + own_name + " after " + partner_name + "'s choice"
                                : "configure before " + own_name + "'s choice";
      break;
    case DisableMoment::kReady:
      where = "configure after " + own_name + "'s choice";
      break;
    case DisableMoment::kActive:
      where = "active";
      break;
  }
  const std::string variant = " (" + where + ")";
  const int disabled = run.lane;
  PairOptions setup = options(seed, trace, run.name);
  setup.watchdog_cycles = kHangCycles;
  LinkPair pair(checks, setup);

  // S stops receiving on the lane, so it leaves S's mask and neither side can use it
  int wiring[kSides][kLanes];
  bool working[kSides][kLanes];
  for (int side = 0; side < kSides; side++)
    for (int lane = 0; lane < kLanes; lane++) {
      wiring[side][lane] = pair.channel[side].lane_map[lane];
      working[side][lane] = true;
    }
  working[own][disabled] = false;
  LaneView view[kSides];
  expected_lanes(wiring, working, kLanes, view);
  checks.note(text_of("lane %d disabled at %s in %s, expecting x%d, A sends on %s, B on %s", disabled,
                      own_name.c_str(), where.c_str(), view[0].width, lanes_text(view[0].tx_map).c_str(),
                      lanes_text(view[1].tx_map).c_str()));

  // Every receive lane carries the partner's training words in its lock and
  // configure, except the partner lane facing a silent one
  const unsigned all_lanes = (1u << kLanes) - 1;
  const int far_lane = wiring[own][disabled];
  unsigned locked_want[kSides];
  locked_want[own] = all_lanes;
  locked_want[partner] = silent ? all_lanes & ~(1u << far_lane) : all_lanes;

  DisabledLaneWatch watch(disabled, view[own].tx_map, silent);
  CapWatch partner_cap;
  RestartWatch restart;
  try {
    if (!bring_up(pair, "training" + variant)) return;
    bool written = write_reg(pair, 0, CLL_REG_TRAIN_TIMEOUT, kStepTimeout) &&
                   write_reg(pair, 1, CLL_REG_TRAIN_TIMEOUT, kStepTimeout);
    checks.check(written, "train timeout" + variant, text_of("TRAIN_TIMEOUT %u at both ends", kStepTimeout));
    traffic(pair, 0.8, 0.9);
    pair.run_cycles(kWarmCycles);

    // Before S's choice the retrain is requested at P. Either every word from S is
    // lost from the request until the write, so that P stays in lock and sends no
    // TS_CONFIG for S to choose from, or every TS_CONFIG from P is, so that P
    // chooses and S cannot.
    TrainingTrace history(checks);
    bool lose_own = false, lose_partner_config = false, partner_armed = false;
    uint64_t partner_ready = 0;  // ps, P's first TS_CONFIG with rx_ready after the request
    pair.channel[own].word_hook = [&](int lane, const LaneWord& word, uint64_t now) {
      watch.word(lane, word, now);
      if (std::getenv("TB_HISTORY")) history.word(own, word, now);
      return lose_own;
    };
    pair.channel[partner].word_hook = [&](int, const LaneWord& word, uint64_t now) {
      partner_cap.word(word);
      restart.word(word, now);
      if (std::getenv("TB_HISTORY")) history.word(partner, word, now);
      cll_ref::TsWord ts;
      bool config = cll_ref::ts_parse(word.data(), &ts) && ts.type == cll_ref::kTsConfig;
      if (partner_armed && config && (ts.flags & cll_ref::kTsRxReady) && !partner_ready) partner_ready = now;
      return lose_partner_config && config;
    };

    Counts before[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
    uint64_t resets_before[kLanes];
    for (int lane = 0; lane < kLanes; lane++) resets_before[lane] = pair.phy[own][lane].resets;
    watch.arm(pair.now());
    partner_armed = true;
    int requester = moment == DisableMoment::kConfig ? partner : own;
    lose_own = moment == DisableMoment::kConfig && !run.partner_chose;
    lose_partner_config = run.partner_chose;
    if (moment != DisableMoment::kActive)
      checks.check(request_retrain(pair, requester), "retrain request" + variant,
                   "CONTROL.RETRAIN written at " + side_name(requester));

    // The write follows the first reset request of detect, or the first word of the
    // chosen phase on S's lanes
    bool reached = true;
    if (moment == DisableMoment::kDetect) {
      reached = pair.run_until(
          [&] {
            for (int lane = 0; lane < kLanes; lane++)
              if (pair.phy_request(own, lane)) return true;
            return false;
          },
          kUpCycles);
    } else if (moment != DisableMoment::kActive) {
      uint64_t* seen = moment == DisableMoment::kLock     ? &watch.first_lock
                       : moment == DisableMoment::kConfig ? &watch.first_config
                                                          : &watch.first_ready;
      reached = pair.run_until(
          [&] {
            watch.flush();
            return *seen != 0 && (!run.partner_chose || partner_ready != 0);
          },
          kUpCycles);
      if (moment == DisableMoment::kConfig) pair.run_cycles(20);
    }
    bool chosen = watch.first_ready != 0;
    Status status = read_status(pair, own);
    const unsigned states[] = {1, kStateLock, kStateConfig, kStateConfig, 4};
    bool in_state = reached && status.valid && status.state == states[int(moment)] &&
                    (moment != DisableMoment::kConfig || !chosen);
    std::string partner_text;
    if (run.partner_chose) {
      Status other = read_status(pair, partner);
      in_state = in_state && other.valid && other.state == kStateConfig && partner_ready != 0;
      partner_text = "; " + partner_name + " " + cases::describe(other) +
                     (partner_ready ? ", its rx_ready seen" : ", its rx_ready not seen");
    }
    std::string ready_text = ", " + own_name + (chosen ? "'s rx_ready seen" : "'s rx_ready not seen");
    checks.check(in_state, own_name + " in " + where,
                 reached ? "STATUS before the write: " + cases::describe(status) + ready_text + partner_text
                         : "phase not seen on " + own_name + "'s lanes");
    if (!in_state) return;
    uint64_t resets[kLanes];
    for (int lane = 0; lane < kLanes; lane++) resets[lane] = pair.phy[own][lane].resets;
    uint64_t accepted[kSides];
    count_accepted(pair, accepted);
    uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    partner_cap.armed = true;
    bool disabled_written =
        write_reg(pair, own, CLL_REG_CONTROL, uint32_t(1u << disabled) << CLL_CONTROL_LANE_DISABLE_SHIFT, 0x2);
    watch.disable_written(pair.now());
    restart.arm(pair.now());
    lose_own = false;
    lose_partner_config = false;

    // Detect needs a lane up to end, so with every PHY lock of S still low the write
    // landed in detect
    if (moment == DisableMoment::kDetect) {
      unsigned locks = 0;
      for (int lane = 0; lane < kLanes; lane++) locks |= unsigned(pair.phy[own][lane].lock) << lane;
      checks.check(disabled_written && locks == 0, "write in detect" + variant,
                   text_of("PHY locks of %s 0x%02x as the write completed", own_name.c_str(), locks));
    }
    uint32_t control = 0;
    bool control_read = read_reg(pair, own, CLL_REG_CONTROL, &control);
    uint32_t disable_bits = (control & CLL_CONTROL_LANE_DISABLE_MASK) >> CLL_CONTROL_LANE_DISABLE_SHIFT;
    checks.check(disabled_written && control_read && disable_bits == (1u << disabled) &&
                     (control & CLL_CONTROL_LINK_ENABLE_MASK),
                 "LANE_DISABLE written" + variant, "CONTROL reads " + hex(control));

    // Up on the lanes left, with every message accepted before the write delivered.
    // A silent lane is up at P in detect but never locks, so P's lock step waits
    // TRAIN_TIMEOUT before it leaves the lane out.
    auto trained = [&] {
      watch.flush();
      return pair.link_up() && pair.monitor[0].trainings > trainings[0] && pair.monitor[1].trainings > trainings[1] &&
             pair.monitor[0].width() < kLanes && pair.monitor[1].width() < kLanes && all_delivered(pair, accepted);
    };
    uint64_t write_time = watch.written_at;
    bool up = pair.run_until(trained, kUpCycles);
    uint64_t up_cycles = (pair.now() - write_time) / kCorePeriod;
    const uint64_t up_low = silent ? kStepTimeout : 0;
    const uint64_t up_high = silent ? 2 * kStepTimeout : kStepTimeout;
    std::string detail;
    bool lanes_ok = up && lanes_match(pair, view, &detail);
    checks.check(up && lanes_ok && up_cycles >= up_low && up_cycles < up_high, "up without the lane" + variant,
                 text_of("%s %llu core cycles after the write (bound %llu to %llu, TRAIN_TIMEOUT %u)%s",
                         up ? "up" : "not up", (unsigned long long)up_cycles, (unsigned long long)up_low,
                         (unsigned long long)up_high, kStepTimeout, detail.c_str()));
    if (!up) return;
    if (run.strict) {
      detail.clear();
      checks.check(locked_match(pair, locked_want, &detail), "LANE_LOCKED without the lane" + variant,
                   "lanes that carried the partner's training words since the last restart" + detail);
    }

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

    // In lock or configure S stops at once, with no flit before it goes quiet. In
    // detect the lane goes quiet at once, and in active once its lane FIFO has drained.
    uint64_t stop_lanes = watch.quiet_at > write_time ? (watch.quiet_at - write_time) / kLanePeriod : 0;
    std::string types;
    bool flit = false;
    for (const auto& type : watch.types_before_quiet) {
      types += (types.empty() ? "" : ",") + type;
      flit = flit || type == "flit";
    }
    if (!silent)
      checks.check(watch.quiet_at != 0 && stop_lanes <= uint64_t(kStopBound) && !flit,
                   own_name + " stops training at once" + variant,
                   text_of("enabled lanes quiet %llu lane cycles after the write (bound %d), word types sent before "
                           "that: %s",
                           (unsigned long long)stop_lanes, kStopBound, types.empty() ? "none" : types.c_str()));
    else if (moment == DisableMoment::kDetect)
      checks.check(watch.lane_words == 0, "disabled lane silent" + variant,
                   text_of("%llu words on lane %d after the write, expected none",
                           (unsigned long long)watch.lane_words, disabled));
    else
      checks.check(watch.late_words == 0, "disabled lane silent" + variant,
                   text_of("%llu words on lane %d later than %d lane cycles after the write, %llu in all",
                           (unsigned long long)watch.late_words, disabled, kStopBound,
                           (unsigned long long)watch.lane_words));
    checks.check(watch.sent_alone == 0, "nothing sent in retrain and detect" + variant,
                 text_of("%llu words on lane %d while the enabled lanes were quiet",
                         (unsigned long long)watch.sent_alone, disabled));

    // Detect asks for a reset of the enabled lanes only. The requests of a detect in
    // which the bit is written rise before it.
    std::string requests;
    bool requests_ok = true;
    for (int lane = 0; lane < kLanes; lane++) {
      uint64_t since = moment == DisableMoment::kDetect ? resets_before[lane] : resets[lane];
      uint64_t count = pair.phy[own][lane].resets - since;
      uint64_t after = pair.phy[own][lane].resets - resets[lane];
      requests += text_of(" %llu", (unsigned long long)count);
      requests_ok = requests_ok && (lane == disabled ? after == 0 : count >= 1);
    }
    checks.check(requests_ok, "PHY reset requests" + variant,
                 text_of("%s's requests per lane%s:%s, expected none on lane %d after the write", own_name.c_str(),
                         moment == DisableMoment::kDetect ? " since the retrain request" : " after the write",
                         requests.c_str(), disabled));

    // Training words on the disabled lane as on the enabled lanes until active, then nothing
    if (!silent)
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
                 text_of("%llu words on lane %d and %llu on other lanes outside the width after %s's first flit; "
                         "%llu TS_START words on lane %d in the training (not judged)",
                         (unsigned long long)watch.silenced_words, disabled, (unsigned long long)watch.outside_words,
                         own_name.c_str(), (unsigned long long)watch.start_words, disabled));

    // The partner sees the new mask, and neither side lowers its cap
    checks.check(watch.config_mask != 0 && !watch.mask_has_lane, own_name + "'s mask without the lane" + variant,
                 text_of("%s's latest rx_lane_mask 0x%02x", own_name.c_str(), watch.config_mask));
    checks.check((watch.own_cap == 0 || watch.own_cap == kLanes) && (partner_cap.cap == 0 || partner_cap.cap == kLanes),
                 "no lower cap in training words" + variant,
                 text_of("least width byte of TS_CONFIG without rx_ready after the write: %s %d, %s %d (0 when none "
                         "was sent), expected %d",
                         own_name.c_str(), watch.own_cap, partner_name.c_str(), partner_cap.cap, kLanes));

    // P had chosen, so it restarts its configure step on S's TS_LOCK without going
    // back through lock
    if (run.partner_chose)
      checks.check(restart.ready_cleared && !restart.lock_seen && !restart.gap_seen && restart.first_flit,
                   partner_name + " restarts its configure step" + variant,
                   text_of("between the write and %s's first flit: TS_CONFIG without rx_ready %s, TS_LOCK %s, quiet "
                           "gap %s, expected only the first",
                           partner_name.c_str(), restart.ready_cleared ? "seen" : "not seen",
                           restart.lock_seen ? "seen" : "not seen", restart.gap_seen ? "seen" : "not seen"));

    // The write counts no event of its own. Both sides retrain from active once, and
    // further retrains of P are allowed, because a side may start its marker on words
    // the other sent before going back through lock. In a strict case S must count
    // exactly one. P is active with a silent lane of its width, which only the lost
    // deskew ends, so it must then count one lock loss.
    Counts after[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
    for (int side = 0; side < kSides; side++) {
      Counts delta = difference(after[side], before[side]);
      bool exact = run.strict && side == own;
      bool deskew = run.strict && silent && side == partner;
      bool lock_loss_ok = side == own ? delta.lock_losses == 0 : deskew ? delta.lock_losses == 1 : true;
      bool ok = delta.valid && delta.failures == 0 && delta.down == 0 && delta.degrades == 1 &&
                (exact ? delta.retrains == 1 : delta.retrains >= 1) && lock_loss_ok;
      std::string lock_text = side == own ? ", no lock loss" : deskew ? ", one lock loss" : "";
      checks.check(ok, "events " + side_name(side) + variant,
                   describe(delta) + text_of(", expected no failure, no link down, one degrade, %s%s",
                                             exact ? "exactly one retrain" : "a retrain", lock_text.c_str()));
    }
    checks.note(text_of("%s trained %d time(s) after the write, first flit %.3f us after it", own_name.c_str(),
                        watch.rounds, double(watch.active_at - write_time) * 1e-6));

    pair.channel[0].word_hook = nullptr;
    pair.channel[1].word_hook = nullptr;

    // Both caps kept: with the bit cleared, the next detect brings the link back to full width
    working[own][disabled] = true;
    LaneView full[kSides];
    expected_lanes(wiring, working, kLanes, full);
    bool cleared = write_reg(pair, own, CLL_REG_CONTROL, 0, 0x2);
    pair.run_cycles(kWarmCycles);
    uint64_t before_full[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    count_accepted(pair, accepted);
    bool requested = cleared && request_retrain(pair, own);
    bool wide = requested && pair.run_until(
                                 [&] {
                                   return pair.link_up() && pair.monitor[0].trainings > before_full[0] &&
                                          pair.monitor[1].trainings > before_full[1] && all_delivered(pair, accepted);
                                 },
                                 kUpCycles);
    detail.clear();
    wide = wide && lanes_match(pair, full, &detail);
    if (wide && run.strict) {
      const unsigned every[kSides] = {all_lanes, all_lanes};
      wide = locked_match(pair, every, &detail);
    }
    checks.check(wide, "full width after the bit is cleared" + variant,
                 text_of("LANE_DISABLE cleared in active and a retrain requested at %s: %s%s", own_name.c_str(),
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

DisableCase at_a(DisableMoment moment, const std::string& name, uint64_t seed) {
  DisableCase run;
  run.name = name;
  run.moment = moment;
  run.lane = int(seed % uint64_t(kLanes));
  return run;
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
  run_disable(checks, seed, trace, at_a(DisableMoment::kLock, "disable_in_lock", seed));
  return 0;
}

int test_disable_in_configure(Checks& checks, uint64_t seed, bool trace) {
  run_disable(checks, seed, trace, at_a(DisableMoment::kConfig, "disable_in_configure", seed));
  return 0;
}

int test_disable_in_configure_ready(Checks& checks, uint64_t seed, bool trace) {
  run_disable(checks, seed, trace, at_a(DisableMoment::kReady, "disable_in_configure_ready", seed));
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

// The bit set at B in configure before its choice, while A has chosen. B goes back
// through lock with no training failure, A restarts its configure step, and both
// agree on the lanes left.
int test_disable_ready_partner(Checks& checks, uint64_t seed, bool trace) {
  DisableCase run = at_a(DisableMoment::kConfig, "disable_ready_partner", seed);
  run.side = 1;
  run.partner_chose = true;
  run.strict = true;
  run_disable(checks, seed, trace, run);
  return 0;
}

// A's bit set in detect, lock, configure before and after A's choice, and active,
// one run each on a pair of its own, then cleared
int test_disable_each_step(Checks& checks, uint64_t seed, bool trace) {
  struct Step {
    DisableMoment moment;
    const char* name;
  };
  const Step steps[] = {{DisableMoment::kDetect, "detect"},
                        {DisableMoment::kLock, "lock"},
                        {DisableMoment::kConfig, "configure"},
                        {DisableMoment::kReady, "configure_ready"},
                        {DisableMoment::kActive, "active"}};
  uint64_t step = 0;
  for (const Step& item : steps) {
    DisableCase run = at_a(item.moment, std::string("disable_each_step_") + item.name, seed + step++);
    run.strict = true;
    checks.note(std::string("step ") + item.name);
    run_disable(checks, seed, trace, run);
  }
  return 0;
}

// STATUS.LANE_LOCKED of receive lanes left out of training that still carry the
// partner's training words: A's lane whose PHY withholds its reset acknowledge, and
// A's lane set in LANE_DISABLE in active, read in training and in active. B's lane
// facing the disabled one carries nothing and must read 0, and after a flush every
// bit must read 0 in A's detect.
int test_lane_locked_left_out(Checks& checks, uint64_t seed, bool trace) {
  const int held = kLanes - 1;
  const int disabled = int(seed % uint64_t(kLanes));
  PairOptions setup = options(seed, trace, "lane_locked_left_out");
  setup.watchdog_cycles = kHangCycles;
  LinkPair pair(checks, setup);

  int wiring[kSides][kLanes];
  bool working[kSides][kLanes];
  for (int side = 0; side < kSides; side++)
    for (int lane = 0; lane < kLanes; lane++) {
      wiring[side][lane] = pair.channel[side].lane_map[lane];
      working[side][lane] = true;
    }
  LaneView full[kSides], withheld[kSides], without[kSides];
  expected_lanes(wiring, working, kLanes, full);
  working[0][held] = false;
  expected_lanes(wiring, working, kLanes, withheld);
  working[0][held] = true;
  working[0][disabled] = false;
  expected_lanes(wiring, working, kLanes, without);
  const unsigned all_lanes = (1u << kLanes) - 1;
  const int far_lane = wiring[0][disabled];
  const unsigned every[kSides] = {all_lanes, all_lanes};
  const unsigned facing[kSides] = {all_lanes, all_lanes & ~(1u << far_lane)};
  checks.note(text_of("lane %d withheld and lane %d disabled at A, B's lane %d faces the disabled one", held, disabled,
                      far_lane));

  auto judge = [&](const std::string& label, const LaneView view[kSides], const unsigned want[kSides],
                   const std::string& why) {
    std::string detail;
    bool ok = lanes_match(pair, view, &detail);
    ok = locked_match(pair, want, &detail) && ok;
    checks.check(ok, label, why + detail);
  };
  auto trained = [&](const uint64_t trainings[kSides], const uint64_t accepted[kSides], int width) {
    return pair.run_until(
        [&] {
          return pair.link_up() && pair.monitor[0].trainings > trainings[0] &&
                 pair.monitor[1].trainings > trainings[1] && pair.monitor[0].width() == width &&
                 pair.monitor[1].width() == width && all_delivered(pair, accepted);
        },
        kUpCycles);
  };
  auto retrain = [&](int width) {
    uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    uint64_t accepted[kSides];
    count_accepted(pair, accepted);
    return request_retrain(pair, 0) && trained(trainings, accepted, width);
  };

  try {
    if (!bring_up(pair, "training")) return 1;
    bool written = write_reg(pair, 0, CLL_REG_TRAIN_TIMEOUT, kStepTimeout) &&
                   write_reg(pair, 1, CLL_REG_TRAIN_TIMEOUT, kStepTimeout);
    checks.check(written, "train timeout", text_of("TRAIN_TIMEOUT %u at both ends", kStepTimeout));
    traffic(pair, 0.8, 0.9);
    pair.run_cycles(kWarmCycles);
    judge("every lane locked at full width", full, every, "after the first training");

    // Not up in detect: the lane stays out of training with its PHY lock low, and
    // B's training words still arrive on it
    pair.phy[0][held].ack_withheld = true;
    bool up = retrain(withheld[0].width);
    checks.check(up, "up without the withheld lane", text_of("A's lane %d acknowledge withheld, x%d expected", held,
                                                             withheld[0].width));
    if (!up) return 0;
    checks.check(!pair.phy[0][held].lock, "withheld lane not up", text_of("PHY lock of A's lane %d %s", held,
                                                                          pair.phy[0][held].lock ? "high" : "low"));
    judge("LANE_LOCKED with a lane not up in detect", withheld, every,
          text_of("A's lane %d left out of training but carrying B's training words", held));
    pair.phy[0][held].ack_withheld = false;
    pair.run_until([&] { return !pair.phy_request(0, held); }, 2000);
    up = retrain(full[0].width);
    checks.check(up, "full width with the acknowledge given", "retrain requested at A");
    if (!up) return 0;

    // A flush restarts the aligner. While A is in detect B still sends flits, so no
    // lane of A has carried a training word since.
    uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    uint64_t accepted[kSides];
    count_accepted(pair, accepted);
    bool requested = request_retrain(pair, 0);
    int detect_reads = 0, set_reads = 0;
    unsigned seen = 0;
    for (int read = 0; read < 400 && requested; read++) {
      Status status = read_status(pair, 0);
      if (!status.valid) break;
      if (status.state == 1) {
        detect_reads++;
        if (status.lanes_locked) set_reads++;
        seen |= status.lanes_locked;
      }
      if (status.state == kStateLock || status.state == kStateConfig || (status.state == 4 && detect_reads)) break;
    }
    checks.check(requested && detect_reads > 0 && set_reads == 0, "LANE_LOCKED clear in detect after a flush",
                 text_of("%d back-to-back reads of A's STATUS in detect, %d of them with LANE_LOCKED set (0x%02x)",
                         detect_reads, set_reads, seen));
    up = trained(trainings, accepted, full[0].width);
    checks.check(up, "full width after the flush", "retrain requested at A");
    if (!up) return 0;
    judge("every lane locked again", full, every, "after the retrain");

    // Set in active, the lane goes quiet and B retrains on lost deskew. B's lock step
    // then waits TRAIN_TIMEOUT for the lane facing it, while A waits in configure
    // with B's TS_LOCK on its own left-out lane.
    for (int side = 0; side < kSides; side++) trainings[side] = pair.monitor[side].trainings;
    count_accepted(pair, accepted);
    written = write_reg(pair, 0, CLL_REG_CONTROL, uint32_t(1u << disabled) << CLL_CONTROL_LANE_DISABLE_SHIFT, 0x2);
    Status own, other;
    bool waiting = false;
    for (int poll = 0; poll < 100 && written && !waiting; poll++) {
      pair.run_cycles(64);
      own = read_status(pair, 0);
      other = read_status(pair, 1);
      waiting = own.state == kStateConfig && other.state == kStateLock;
    }
    pair.run_cycles(500);
    own = read_status(pair, 0);
    other = read_status(pair, 1);
    checks.check(written && waiting && own.state == kStateConfig && other.state == kStateLock &&
                     own.lanes_locked == facing[0] && other.lanes_locked == facing[1],
                 "LANE_LOCKED in training with a lane disabled",
                 text_of("A %s, expected configure with 0x%02x; B %s, expected lock with 0x%02x",
                         cases::describe(own).c_str(), facing[0], cases::describe(other).c_str(), facing[1]));
    up = trained(trainings, accepted, without[0].width);
    checks.check(up, "up without the disabled lane", text_of("lane %d disabled at A in active, x%d expected", disabled,
                                                             without[0].width));
    if (!up) return 0;
    judge("LANE_LOCKED in active with a lane disabled", without, facing,
          text_of("A's lane %d left out but carrying B's training words, B's lane %d carrying nothing", disabled,
                  far_lane));

    // Cleared: back to full width with every lane locked
    written = write_reg(pair, 0, CLL_REG_CONTROL, 0, 0x2);
    pair.run_cycles(kWarmCycles);
    up = written && retrain(full[0].width);
    checks.check(up, "full width after the bit is cleared", "retrain requested at A");
    if (!up) return 0;
    judge("every lane locked after the bit is cleared", full, every, "after the retrain");

    pair.drain(100000);
    pair.finish();
  } catch (const TestAbort& abort) {
    checks.check(false, "run", abort.what());
    pair.options.watchdog_cycles = UINT64_MAX;
    for (int side = 0; side < kSides; side++)
      checks.note(side_name(side) + " " + cases::describe(read_status(pair, side)));
  }
  return 0;
}

}  // namespace tb
