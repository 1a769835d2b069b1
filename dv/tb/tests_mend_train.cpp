// Retrain of one end with the other idle, and a core reset in the first detect

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <deque>

#include "case_tests.h"
#include "cll_regs.h"
#include "register_map.h"

namespace tb {
namespace {

using namespace cases;

constexpr uint32_t kPartnerTimeout = 5000;  // TRAIN_TIMEOUT at B, core cycles
constexpr uint64_t kWarmCycles = 3000;
constexpr uint64_t kTrafficCycles = 6000;

// REPLAY_LIMIT at A when A holds a flit. Its timer retrains A after (limit + 1)
// timeouts of 1,024 cycles, and at the reset value of 8 that is after B's lock
// step has timed out, so B would fail a step and the link come back narrower.
constexpr uint32_t kHeldReplayLimit = 2;

// From the CONTROL.RETRAIN write at B to both ends active at full width. B spends 24
// cycles in retrain, at most an eighth of its timeout in detect (later it would
// leave lanes out), and at most its timeout in lock and in configure, or the step
// fails. A partner TS_LOCK restarts the configure timeout, but A locks on B's
// words as soon as it trains, so that adds only A's lock and deskew. We allow 500
// cycles for that, the channel and the start marker.
constexpr uint64_t kBackBound = 24 + kPartnerTimeout / 8 + 2 * uint64_t(kPartnerTimeout) + 500;

std::string text_of(const char* format, ...) __attribute__((format(printf, 1, 2)));
std::string text_of(const char* format, ...) {
  char text[600];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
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

std::string describe_delta(const Events& after, const Events& before) {
  return text_of("retrains +%u, training failures +%u, link down +%u, degrades +%u", after.retrains - before.retrains,
                 after.failures - before.failures, after.down - before.down, after.degrades - before.degrades);
}

// Newest data flit each side has sent, and the newest ack of it that has reached
// that side intact
class AckTracker {
 public:
  void attach(LinkPair& pair) {
    pair.flit_observer = [this](const FlitInfo& info, bool corrupted, uint64_t received) {
      if (info.lcw.is_data && info.is_new) {
        sent_any_[info.side] = true;
        newest_[info.side] = info.lcw.seq;
        new_at_[info.side] = info.time;
      }
      if (!corrupted) acks_[1 - info.side].push_back({received, info.lcw.ack});
    };
  }

  // Data flits of a side not yet covered by an ack it has received
  int unacked(int side, uint64_t now) {
    auto& queue = acks_[side];
    while (!queue.empty() && queue.front().first <= now) {
      acked_[side] = queue.front().second;
      ack_known_[side] = true;
      queue.pop_front();
    }
    if (!sent_any_[side]) return 0;
    if (!ack_known_[side]) return -1;
    int behind = cll_ref::seq_diff(newest_[side], acked_[side]);
    return behind < cll_ref::kSeqHalf ? behind : 0;
  }
  uint64_t new_at(int side) const { return new_at_[side]; }

 private:
  bool sent_any_[kSides] = {};
  uint16_t newest_[kSides] = {};
  uint64_t new_at_[kSides] = {};
  bool ack_known_[kSides] = {};
  uint16_t acked_[kSides] = {};
  std::deque<std::pair<uint64_t, uint16_t>> acks_[kSides];
};

// Both ends active at full width with everything delivered and acknowledged, A with the
// given RETRAIN_BAD_FLITS and B with TRAIN_TIMEOUT 5,000, then CONTROL.RETRAIN at
// B. With unacked set, A has sent one data flit that B has not acknowledged when
// the write lands.
int run_partner_retrain(Checks& checks, uint64_t seed, bool trace, const std::string& name, uint32_t bad_flits,
                        bool unacked) {
  LinkPair pair(checks, options(seed, trace, name));
  AckTracker acks;
  acks.attach(pair);
  std::string variant = text_of(" (A RETRAIN_BAD_FLITS %u%s)", bad_flits,
                                unacked ? ", A holding a flit with REPLAY_LIMIT 2" : "");

  try {
    if (!bring_up(pair, "training")) return 1;
    checks.check(pair.monitor[0].width() == kLanes && pair.monitor[1].width() == kLanes, "width",
                 text_of("x%d both ways", pair.monitor[0].width()));
    bool written = write_reg(pair, 0, CLL_REG_RETRAIN_BAD_FLITS, bad_flits) &&
                   write_reg(pair, 1, CLL_REG_TRAIN_TIMEOUT, kPartnerTimeout) &&
                   (!unacked || write_reg(pair, 0, CLL_REG_REPLAY_LIMIT, kHeldReplayLimit));
    uint32_t bad_read = 0, timeout_read = 0;
    bool read_back = read_reg(pair, 0, CLL_REG_RETRAIN_BAD_FLITS, &bad_read) &&
                     read_reg(pair, 1, CLL_REG_TRAIN_TIMEOUT, &timeout_read);
    checks.check(written && read_back && bad_read == bad_flits && timeout_read == kPartnerTimeout, "registers",
                 text_of("A RETRAIN_BAD_FLITS %u, B TRAIN_TIMEOUT %u", bad_read, timeout_read));

    // Traffic, then nothing outstanding either way
    traffic(pair, 0.8, 0.9);
    pair.run_cycles(kWarmCycles);
    if (!pair.drain(200000)) return 0;
    int held[kSides] = {acks.unacked(0, pair.now()), acks.unacked(1, pair.now())};
    checks.check(held[0] == 0 && held[1] == 0, "all acknowledged",
                 text_of("A has %d and B %d data flits unacknowledged", held[0], held[1]));

    Events before[kSides] = {read_events(pair, 0), read_events(pair, 1)};
    uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};

    // One message from A, and the write as its first flit leaves A
    if (unacked) {
      uint64_t sent_before = pair.board[0][0].sent.size();
      SourceConfig& config = pair.source[0][0].config;
      config = SourceConfig();
      config.enabled = true;
      config.min_slots = config.max_slots = 4;
      config.max_messages = pair.source[0][0].accepted_messages + 1;
      uint64_t since = pair.now();
      bool left = pair.run_until([&] { return acks.new_at(0) > since; }, 2000);
      checks.check(left && pair.board[0][0].sent.size() == sent_before + 1, "A's flit sent",
                   left ? "one data flit from A on the wire" : "no data flit from A within 2,000 cycles");
    }
    uint64_t write_time = pair.now();
    bool requested = write_reg(pair, 1, CLL_REG_CONTROL, CLL_CONTROL_LINK_ENABLE_MASK | CLL_CONTROL_RETRAIN_MASK, 0x1);
    int a_unacked = acks.unacked(0, pair.now());
    checks.check(requested, "retrain request", "CONTROL.RETRAIN written at B");
    checks.check(unacked ? a_unacked > 0 : a_unacked == 0, "A's flits at the write",
                 text_of("%d unacknowledged, expected %s", a_unacked, unacked ? "at least one" : "none"));

    // Back at full width on both ends within the bound
    auto back = [&] {
      for (int side = 0; side < kSides; side++)
        if (pair.monitor[side].trainings <= trainings[side] || !pair.monitor[side].in_flits() ||
            pair.monitor[side].width() != kLanes)
          return false;
      return true;
    };
    bool up = pair.run_until(back, kBackBound);
    uint64_t took = (pair.now() - write_time) / kCorePeriod;
    Status status[kSides] = {read_status(pair, 0), read_status(pair, 1)};
    checks.check(up, text_of("back at x%d", kLanes) + variant,
                 up ? text_of("both ends sending flits at x%d %llu core cycles after the write (bound %llu)", kLanes,
                              (unsigned long long)took, (unsigned long long)kBackBound)
                    : text_of("not back within %llu core cycles: A trained %llu time(s) and B %llu time(s) since "
                              "the write, A %s, B %s",
                              (unsigned long long)kBackBound,
                              (unsigned long long)(pair.monitor[0].trainings - trainings[0]),
                              (unsigned long long)(pair.monitor[1].trainings - trainings[1]),
                              describe(status[0]).c_str(), describe(status[1]).c_str()));
    for (int side = 0; side < kSides; side++)
      checks.check(status[side].valid && status[side].state == CLL_STATE_ACTIVE && status[side].width == kLanes,
                   "STATUS " + side_name(side), describe(status[side]) + text_of(", expected state 4 at x%d", kLanes));

    if (!up) {
      // Where the link ends up, for the record
      pair.run_cycles(3 * kPartnerTimeout);
      for (int side = 0; side < kSides; side++)
        checks.note(side_name(side) + " " + std::to_string(3 * kPartnerTimeout) + " core cycles later: " +
                    describe(read_status(pair, side)) + ", " +
                    describe_delta(read_events(pair, side), before[side]));
    }
    for (int side = 0; side < kSides; side++) {
      Events after = read_events(pair, side);
      checks.check(after.valid && before[side].valid && after.failures == before[side].failures &&
                       after.down == before[side].down && after.degrades == before[side].degrades,
                   "events " + side_name(side), describe_delta(after, before[side]) +
                                                    ", expected no training failure, link down or degrade");
    }
    if (!up) return 0;

    // Traffic after the retrain, exactly once and in order
    traffic(pair, 0.8, 0.9);
    pair.run_cycles(kTrafficCycles);
    pair.drain(200000);
    uint64_t after_write = 0;
    for (int side = 0; side < kSides; side++)
      for (int vc = 0; vc < kChannels; vc++)
        for (const auto& message : pair.board[side][vc].sent)
          if (message.first_time > write_time) after_write++;
    checks.check(after_write > 0, "traffic after the retrain",
                 std::to_string(after_write) + " messages accepted after the write");
    pair.finish();
  } catch (const TestAbort& abort) {
    checks.check(false, "run" + variant, abort.what());
    for (int side = 0; side < kSides; side++) checks.note(side_name(side) + " " + describe(read_status(pair, side)));
  }
  return 0;
}

// phy_rst_req_o and phy_rst_ack_i of one lane at every simulation step
struct RequestLog {
  bool level = false, ack_seen = false;
  int rises = 0, rises_on_ack = 0, early_falls = 0;
  std::string edges;  // ns of each change of the request

  void sample(bool request, bool ack, uint64_t now) {
    if (request != level && edges.size() < 120) edges += text_of(" %s%.1f", request ? "+" : "-", double(now) / 1000);
    if (request && !level) {
      rises++;
      if (ack) rises_on_ack++;
      ack_seen = false;
    } else if (request && ack) {
      ack_seen = true;
    }
    if (!request && level && !ack_seen) early_falls++;
    level = request;
  }
};

struct ResetRound {
  bool reset = true;     // false: power-up with the drawn PHY timing alone
  int lane = 0;          // A's lane whose acknowledge starts the reset
  int after_ack = 0;     // core cycles from that acknowledge to rst_ni low
  int reset_cycles = 0;  // core cycles with rst_ni low
};

// Power-up with the PHY acknowledging 3 to 40 lane cycles after a request and
// dropping 2 to 11 after it falls. In A's first detect, rst_ni of A falls 0 to 2
// core cycles after the acknowledge of one lane and stays low 3 to 5 cycles. A's
// request of each lane fell in the reset, and the old acknowledge stays until 2
// to 11 lane cycles after rst_ni rises. Detect must then raise one new request on
// every lane once that acknowledge has dropped and hold it until its own.
void reset_round(Checks& checks, uint64_t seed, bool trace, int round, std::mt19937_64& rng, bool with_reset) {
  ResetRound draw;
  draw.reset = with_reset;
  draw.lane = int(rng() % kLanes);
  draw.after_ack = int(rng() % 3);
  draw.reset_cycles = 3 + int(rng() % 3);
  std::string label = draw.reset ? text_of(" round %d (lane %d, reset %d core cycles after its acknowledge for %d)",
                                           round, draw.lane, draw.after_ack, draw.reset_cycles)
                                 : text_of(" round %d (no reset)", round);

  LinkPair pair(checks, options(seed * 64 + uint64_t(round), trace, "phy_reset_core_reset"));
  for (auto& per_side : pair.phy)
    for (auto& lane : per_side) lane.rng = &rng;
  RequestLog log[kLanes];
  auto watch = [&] {
    for (int lane = 0; lane < kLanes; lane++)
      log[lane].sample(pair.phy_request(0, lane), pair.phy[0][lane].ack, pair.now());
  };
  auto run_watching = [&](const std::function<bool()>& done, uint64_t cycles) {
    return pair.run_until(
        [&] {
          watch();
          return done();
        },
        cycles);
  };

  try {
    pair.run_cycles(8);
    pair.set_lane_reset(0, false);
    pair.set_lane_reset(1, false);
    pair.run_cycles(3);
    pair.set_core_reset(0, false);
    pair.set_core_reset(1, false);

    bool acked = run_watching([&] { return pair.phy[0][draw.lane].ack; }, 2000);
    if (!checks.check(acked, "first acknowledge" + label, acked ? "seen" : "none within 2,000 core cycles")) return;
    for (int cycle = 0; cycle < draw.after_ack; cycle++) pair.step_to_core_edge(0);
    if (draw.reset) pair.set_core_reset(0, true);
    for (int cycle = 0; cycle < draw.reset_cycles; cycle++) pair.step_to_core_edge(0);
    bool old_ack[kLanes];
    for (int lane = 0; lane < kLanes; lane++) {
      old_ack[lane] = pair.phy[0][lane].ack;
      if (!draw.reset) continue;
      log[lane] = RequestLog();
      log[lane].level = pair.phy_request(0, lane);
      log[lane].ack_seen = true;  // a request still high here is the one the reset withdraws
    }
    if (draw.reset) pair.set_core_reset(0, false);
    watch();

    // Up to the link carrying flits: a request on every lane, raised on a low acknowledge
    uint64_t lock_trainings = pair.monitor[0].trainings;
    bool trained = run_watching([&] { return pair.link_up() && pair.monitor[0].trainings > lock_trainings; },
                                kTrainCycles);
    std::string per_lane;
    bool once = true;
    for (int lane = 0; lane < kLanes; lane++) {
      per_lane += text_of("%slane %d: old acknowledge %s, %d request(s), %d on a high acknowledge, %d before its "
                          "acknowledge",
                          lane ? "; " : "", lane, old_ack[lane] ? "high" : "low", log[lane].rises,
                          log[lane].rises_on_ack, log[lane].early_falls);
      once = once && log[lane].rises == 1 && log[lane].rises_on_ack == 0 && log[lane].early_falls == 0;
    }
    checks.check(once, "requests after the reset" + label, per_lane);
    checks.check(trained && pair.monitor[0].width() == kLanes && pair.monitor[1].width() == kLanes,
                 text_of("trained at x%d", kLanes) + label,
                 text_of("%s, x%d A->B, x%d B->A", trained ? "up" : "not up", pair.monitor[0].width(),
                         pair.monitor[1].width()));
    if (!trained) return;

    traffic(pair, 0.8, 0.9);
    pair.run_cycles(kTrafficCycles);
    pair.drain(200000);
    pair.finish();
  } catch (const TestAbort& abort) {
    checks.check(false, "run" + label, abort.what());
    std::string seen;
    for (int lane = 0; lane < kLanes; lane++)
      seen += text_of("%slane %d: %d request(s), %d on a high acknowledge, at ns%s", lane ? "; " : "", lane,
                      log[lane].rises, log[lane].rises_on_ack, log[lane].edges.c_str());
    checks.note("A's requests: " + seen);
  }
}

}  // namespace

int test_partner_retrain_idle(Checks& checks, uint64_t seed, bool trace) {
  return run_partner_retrain(checks, seed, trace, "partner_retrain_idle", 0, false);
}

int test_partner_retrain_unacked(Checks& checks, uint64_t seed, bool trace) {
  return run_partner_retrain(checks, seed, trace, "partner_retrain_unacked", 0, true);
}

int test_partner_retrain_bad_flits(Checks& checks, uint64_t seed, bool trace) {
  run_partner_retrain(checks, seed, trace, "partner_retrain_bad_flits_1", 1, false);
  run_partner_retrain(checks, seed, trace, "partner_retrain_bad_flits_15", 15, false);
  return 0;
}

int test_phy_reset_core_reset(Checks& checks, uint64_t seed, bool trace) {
  constexpr int kRounds = 8;
  std::mt19937_64 rng(seed * 1000003 + 11);
  for (int round = 0; round < kRounds; round++) reset_round(checks, seed, trace, round, rng, true);
  return 0;
}

int test_phy_reset_timing(Checks& checks, uint64_t seed, bool trace) {
  constexpr int kRounds = 4;
  std::mt19937_64 rng(seed * 1000003 + 13);
  for (int round = 0; round < kRounds; round++) reset_round(checks, seed, trace, round, rng, false);
  return 0;
}

}  // namespace tb
