// One A->B lane that keeps its lock but corrupts every word from the first flit on

#include <algorithm>
#include <cstdio>

#include "case_tests.h"
#include "cll_regs.h"
#include "register_map.h"

namespace tb {
namespace {

using namespace cases;

// A's transmit lane, wired straight to B's receive lane of the same number
constexpr int kBadLane = kLanes > 2 ? 2 : kLanes - 1;

// Allowance on top of one train_timeout for the retrain, detect, configure and
// marker steps, each of which takes a few hundred cycles over the default channel
constexpr uint64_t kTrainingSteps = 10000;

// Slack per replay timer period for the resend to reach the wire
constexpr uint64_t kResendSlack = 64;

double to_cycles(uint64_t ps) { return double(ps) / double(kCorePeriod); }

struct Settings {
  uint32_t timeout = 0, limit = 0, train = 0;
  bool valid = false;
};

Settings read_settings(LinkPair& pair, int side) {
  Settings settings;
  settings.valid = read_reg(pair, side, CLL_REG_REPLAY_TIMEOUT, &settings.timeout) &&
                   read_reg(pair, side, CLL_REG_REPLAY_LIMIT, &settings.limit) &&
                   read_reg(pair, side, CLL_REG_TRAIN_TIMEOUT, &settings.train);
  return settings;
}

struct Counts {
  uint32_t timeouts = 0, limit = 0, retrains = 0, degrades = 0, failures = 0, down = 0, bad = 0;
  bool valid = false;
};

Counts read_counts(LinkPair& pair, int side) {
  Counts counts;
  uint32_t crc = 0, uncorrectable = 0;
  counts.valid = read_count(pair, side, CLL_CNT_TX_REPLAY_TIMEOUTS, &counts.timeouts) &&
                 read_count(pair, side, CLL_CNT_TX_REPLAY_LIMIT, &counts.limit) &&
                 read_count(pair, side, CLL_CNT_LT_RETRAINS, &counts.retrains) &&
                 read_count(pair, side, CLL_CNT_LT_DEGRADES, &counts.degrades) &&
                 read_count(pair, side, CLL_CNT_LT_TRAIN_FAILURES, &counts.failures) &&
                 read_count(pair, side, CLL_CNT_LT_LINK_DOWN, &counts.down) &&
                 read_count(pair, side, CLL_CNT_RX_CRC_FAILURES, &crc) &&
                 read_count(pair, side, CLL_CNT_RX_UNCORRECTABLE, &uncorrectable);
  counts.bad = crc + uncorrectable;
  return counts;
}

uint64_t delivered_messages(const LinkPair& pair, int sender) {
  uint64_t total = 0;
  for (int vc = 0; vc < kChannels; vc++) total += pair.board[sender][vc].delivered;
  return total;
}

std::string lanes_text(const std::vector<int>& lanes) {
  std::string text;
  for (int lane : lanes) text += (text.empty() ? "" : ",") + std::to_string(lane);
  return "(" + text + ")";
}

// STATUS of each side against the lane rules, with the bad lane out of B's receive lanes
void check_lanes(LinkPair& pair, Checks& checks, const LaneView view[kSides], const bool working[kSides][kLanes]) {
  for (int side = 0; side < kSides; side++) {
    Status status = read_status(pair, side);
    const LaneView& expect = view[side];
    unsigned need = 0, lost = 0;
    for (int lane : expect.rx_map) need |= 1u << lane;
    for (int lane = 0; lane < kLanes; lane++)
      if (!working[side][lane]) lost |= 1u << lane;
    bool ok = status.valid && status.state == 4 && status.width == unsigned(expect.width) &&
              (status.lanes_locked & need) == need && (status.lanes_locked & lost) == 0 &&
              pair.monitor[1 - side].width() == expect.width;
    if (expect.width >= 2) ok = ok && status.reversed == expect.reversed;
    char text[240];
    std::snprintf(text, sizeof(text),
                  "%s, partner sends on %d lanes; expected active x%d, reversed %d, receive lanes %s locked, "
                  "0x%02x not",
                  describe(status).c_str(), pair.monitor[1 - side].width(), expect.width, int(expect.reversed),
                  lanes_text(expect.rx_map).c_str(), lost);
    checks.check(ok, "lanes after the retrain " + side_name(side), text);
  }
}

}  // namespace

// A has data queued when the link first comes up, and from A's first flit on
// every word on its transmit lane 2 arrives damaged beyond repair, while the
// PHY keeps lock and signal detect up. No flit reaches B good, so B NAKs
// nothing. With the timer on, A's replay timer must resend the oldest flit
// until the replay limit starts a retrain, and the link must come back without
// the lane. With timer_off, A's REPLAY_TIMEOUT is 0 and the link must stall
// until a retrain is requested through A's CONTROL register.
int test_lane_corrupt(Checks& checks, uint64_t seed, bool trace, bool timer_off) {
  const std::string name = timer_off ? "lane_corrupt_stall" : "lane_corrupt";
  PairOptions setup = options(seed, trace, name);
  LinkPair pair(checks, setup);

  // Damage starts with the first word on the lane after a start marker that is
  // not a training word. Words before training are not looked at, because the
  // lane can show one with valid in its first cycles of reset.
  bool marker = false, armed = false;
  uint64_t armed_time = 0, late_words = 0;
  pair.channel[0].word_hook = [&](int lane, const LaneWord& word, uint64_t now) {
    if (lane != kBadLane) return false;
    cll_ref::TsWord ts;
    if (!armed && cll_ref::ts_parse(word.data(), &ts)) {
      marker = marker || ts.type == cll_ref::kTsStart;
      return false;
    }
    if (!armed && !marker) return false;
    if (!armed) {
      armed = true;
      armed_time = now;
    }
    if (pair.monitor[0].trainings > 1) late_words++;
    return true;
  };

  // A's flits in the first session, wire times in ps, and the messages B had
  // passed on when A's first flit after the retrain left
  uint64_t first_flit = 0, last_flit = 0, oldest_sent = 0, delivered_before = UINT64_MAX;
  int oldest = -1;
  std::vector<uint64_t> resends;
  pair.flit_observer = [&](const FlitInfo& info, bool, uint64_t) {
    if (info.side != 0) return;
    if (pair.monitor[0].trainings != 1) {
      if (delivered_before == UINT64_MAX) delivered_before = delivered_messages(pair, 0);
      return;
    }
    if (!first_flit) first_flit = info.first_time;
    last_flit = info.time;
    if (oldest < 0 && info.is_new) {
      oldest = info.lcw.seq;
      oldest_sent = info.time;
    } else if (info.is_replay && info.lcw.seq == oldest) {
      resends.push_back(info.time);
    }
  };

  // Reset ends, then settings are read and A's data queued before training ends
  pair.run_cycles(8);
  pair.set_lane_reset(0, false);
  pair.set_lane_reset(1, false);
  pair.run_cycles(3);
  pair.set_core_reset(0, false);
  pair.set_core_reset(1, false);
  Settings settings[kSides] = {read_settings(pair, 0), read_settings(pair, 1)};
  char text[400];
  std::snprintf(text, sizeof(text), "A REPLAY_TIMEOUT %u, REPLAY_LIMIT %u, TRAIN_TIMEOUT %u; B TRAIN_TIMEOUT %u",
                settings[0].timeout, settings[0].limit, settings[0].train, settings[1].train);
  checks.check(settings[0].valid && settings[1].valid && settings[0].timeout == CLL_REPLAY_TIMEOUT_RESET &&
                   settings[0].limit == CLL_REPLAY_LIMIT_RESET && settings[0].train == CLL_TRAIN_TIMEOUT_RESET &&
                   settings[1].train == CLL_TRAIN_TIMEOUT_RESET,
               "default settings", text);
  const uint64_t period = settings[0].timeout;
  const uint64_t limit = settings[0].limit;
  const uint64_t train = std::max(settings[0].train, settings[1].train);
  if (timer_off) {
    uint32_t value = 1;
    bool written = write_reg(pair, 0, CLL_REG_REPLAY_TIMEOUT, 0) && read_reg(pair, 0, CLL_REG_REPLAY_TIMEOUT, &value);
    checks.check(written && value == 0, "replay timer off at A", "REPLAY_TIMEOUT reads " + std::to_string(value));
  }
  for (int vc = 0; vc < kChannels; vc++) {
    SourceConfig& config = pair.source[0][vc].config;
    config = SourceConfig();
    config.enabled = true;
  }
  pair.set_ready_prob(1.0);
  if (!pair.wait_link_up(kTrainCycles, "training")) return 1;
  if (armed)
    std::snprintf(text, sizeof(text), "A's lane %d damaged from %.0f cycles after the first column of A's first flit",
                  kBadLane, (double(armed_time) - double(first_flit)) / double(kCorePeriod));
  else
    std::snprintf(text, sizeof(text), "no word damaged on A's lane %d", kBadLane);
  checks.check(armed && armed_time == first_flit, "damage from the first flit", text);

  Counts before[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
  for (int side = 0; side < kSides; side++) write_reg(pair, side, CLL_REG_IRQ_STATUS, CLL_IRQ_ALL);
  uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
  bool up = false;

  if (!timer_off) {
    // The oldest flit is resent once per timer period, and the resend made at
    // a count of replay_limit starts the retrain, so the retrain follows the
    // first send of the oldest flit by replay_limit + 1 periods. Lock then
    // waits out one train_timeout for the bad lane before leaving it out.
    const uint64_t retrain_bound = (limit + 1) * (period + kResendSlack);
    const uint64_t relink_bound = train + kTrainingSteps;
    up = wait_retrained(pair, trainings, retrain_bound + relink_bound);
    uint64_t relink_time = pair.monitor[0].first_flit_time;

    double retrain_at = oldest >= 0 ? to_cycles(last_flit - oldest_sent) : -1.0;
    std::snprintf(text, sizeof(text),
                  "last flit before the retrain %.0f cycles after flit %d was first sent (%llu to %llu, "
                  "REPLAY_LIMIT + 1 timer periods of %llu)",
                  retrain_at, oldest, (unsigned long long)((limit + 1) * period - kResendSlack),
                  (unsigned long long)retrain_bound, (unsigned long long)period);
    std::printf("MEASURED %s: %s\n", name.c_str(), text);
    checks.check(oldest >= 0 && retrain_at + double(kResendSlack) >= double((limit + 1) * period) &&
                     retrain_at <= double(retrain_bound),
                 "retrain by the replay limit", text);

    // Spacing of the resends of the oldest flit, from its first send on
    uint64_t worst = 0, least = UINT64_MAX;
    uint64_t previous = oldest_sent;
    for (uint64_t time : resends) {
      uint64_t gap = uint64_t(to_cycles(time - previous) + 0.5);
      worst = std::max(worst, gap);
      least = std::min(least, gap);
      previous = time;
    }
    std::snprintf(text, sizeof(text),
                  "%zu resends of flit %d before the retrain (expected %llu or %llu), %llu to %llu cycles apart "
                  "(expected %llu to %llu)",
                  resends.size(), oldest, (unsigned long long)limit, (unsigned long long)limit + 1,
                  (unsigned long long)(resends.empty() ? 0 : least), (unsigned long long)worst,
                  (unsigned long long)(period - 8), (unsigned long long)(period + kResendSlack));
    std::printf("MEASURED %s: %s\n", name.c_str(), text);
    checks.check((resends.size() == limit || resends.size() == limit + 1) && least + 8 >= period &&
                     worst <= period + kResendSlack,
                 "timer resends of the oldest flit", text);
    std::snprintf(text, sizeof(text), "first flit at x%d %.0f cycles after the last flit at x%d (at most %llu)",
                  pair.monitor[0].width(), up ? to_cycles(relink_time - last_flit) : -1.0, kLanes,
                  (unsigned long long)relink_bound);
    std::printf("MEASURED %s: %s\n", name.c_str(), text);
    checks.check(up && relink_time - last_flit <= relink_bound * kCorePeriod, "link back after the retrain", text);
  } else {
    // The stall must outlast three times the replay_limit + 1 default timer
    // periods after which the timer would have started the retrain
    const uint64_t stall = 3 * (limit + 1) * CLL_REPLAY_TIMEOUT_RESET;
    pair.run_cycles(stall);
    Counts stalled[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
    Status status[kSides] = {read_status(pair, 0), read_status(pair, 1)};
    std::snprintf(text, sizeof(text),
                  "after %llu cycles: %llu A->B messages delivered, %zu resends of flit %d, A replay timeouts +%u, "
                  "retrains A +%u B +%u, trainings A->B +%llu; A %s, B %s",
                  (unsigned long long)stall, (unsigned long long)delivered_messages(pair, 0), resends.size(), oldest,
                  stalled[0].timeouts - before[0].timeouts, stalled[0].retrains - before[0].retrains,
                  stalled[1].retrains - before[1].retrains,
                  (unsigned long long)(pair.monitor[0].trainings - trainings[0]), describe(status[0]).c_str(),
                  describe(status[1]).c_str());
    std::printf("MEASURED %s: %s\n", name.c_str(), text);
    checks.check(oldest >= 0 && stalled[0].valid && stalled[1].valid && delivered_messages(pair, 0) == 0 &&
                     resends.empty() && stalled[0].timeouts == before[0].timeouts &&
                     stalled[0].retrains == before[0].retrains && stalled[1].retrains == before[1].retrains &&
                     pair.monitor[0].trainings == trainings[0] && status[0].state == 4 && status[1].state == 4 &&
                     status[0].width == unsigned(kLanes) && status[1].width == unsigned(kLanes),
                 "stall with the timer off", text);

    bool written =
        write_reg(pair, 0, CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_RETRAIN_MASK, 0x1);
    checks.check(written, "retrain request", "CONTROL.RETRAIN written at A");
    uint64_t request = pair.now();
    const uint64_t relink_bound = train + kTrainingSteps;
    up = wait_retrained(pair, trainings, relink_bound);
    uint64_t relink_time = pair.monitor[0].first_flit_time;
    std::snprintf(text, sizeof(text), "first flit at x%d %.0f cycles after the request (at most %llu)",
                  pair.monitor[0].width(), up ? to_cycles(relink_time - request) : -1.0,
                  (unsigned long long)relink_bound);
    std::printf("MEASURED %s: %s\n", name.c_str(), text);
    checks.check(up && relink_time - request <= relink_bound * kCorePeriod, "link back after the retrain request",
                 text);
  }
  if (!up) {
    pair.flit_observer = nullptr;
    pair.channel[0].word_hook = nullptr;
    return 1;
  }

  // Nothing went through before the retrain
  pair.run_cycles(2000);
  Counts after[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
  std::snprintf(text, sizeof(text),
                "B counted %u bad flits, %llu A->B messages delivered when A sent its first flit at x%d",
                after[1].bad - before[1].bad, (unsigned long long)delivered_before, pair.monitor[0].width());
  checks.check(after[1].valid && after[1].bad > before[1].bad && delivered_before == 0,
               "nothing good before the retrain", text);

  // Width and lanes
  int wiring[kSides][kLanes];
  bool working[kSides][kLanes];
  for (int side = 0; side < kSides; side++)
    for (int lane = 0; lane < kLanes; lane++) {
      wiring[side][lane] = pair.channel[side].lane_map[lane];
      working[side][lane] = true;
    }
  working[1][pair.channel[0].lane_map[kBadLane]] = false;
  LaneView view[kSides];
  expected_lanes(wiring, working, kLanes, view);
  check_lanes(pair, checks, view, working);
  checks.check(late_words == 0, "bad lane idle after the retrain",
               std::to_string(late_words) + " words sent on A's lane " + std::to_string(kBadLane));

  // Counters over the case
  uint32_t timeouts = after[0].timeouts - before[0].timeouts;
  uint32_t limits = after[0].limit - before[0].limit;
  uint64_t expected_timeouts = timer_off ? 0 : limit + 1;
  uint64_t expected_limits = timer_off ? 0 : 1;
  std::snprintf(text, sizeof(text), "replay timeouts +%u (expected %llu), replay limit +%u (expected %llu)", timeouts,
                (unsigned long long)expected_timeouts, limits, (unsigned long long)expected_limits);
  checks.check(after[0].valid && timeouts == expected_timeouts && limits == expected_limits, "replay counters A",
               text);
  for (int side = 0; side < kSides; side++) {
    uint32_t retrains = after[side].retrains - before[side].retrains;
    uint32_t degrades = after[side].degrades - before[side].degrades;
    uint32_t failures = after[side].failures - before[side].failures;
    uint32_t down = after[side].down - before[side].down;
    uint32_t irq = 0;
    bool readable = read_reg(pair, side, CLL_REG_IRQ_STATUS, &irq);
    std::snprintf(text, sizeof(text),
                  "retrains +%u, degrades +%u (expected 1), training failures +%u, link down +%u, IRQ_STATUS %s",
                  retrains, degrades, failures, down, hex(irq).c_str());
    checks.check(after[side].valid && readable && retrains >= 1 && degrades == 1 && failures == 0 && down == 0 &&
                     (irq & CLL_IRQ_DEGRADE) != 0,
                 "training counters " + side_name(side), text);
  }

  // Traffic both ways, then every message once and in order
  for (int vc = 0; vc < kChannels; vc++) {
    SourceConfig& config = pair.source[1][vc].config;
    config = SourceConfig();
    config.enabled = true;
    config.valid_prob = 0.5;
  }
  pair.run_cycles(5000);
  pair.drain(400000);
  pair.flit_observer = nullptr;
  pair.channel[0].word_hook = nullptr;
  pair.finish();
  return 0;
}

}  // namespace tb
