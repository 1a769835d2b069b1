// window_wrap: a full replay window across the sequence wrap

#include <algorithm>
#include <cstdio>
#include <deque>

#include "case_tests.h"
#include "cll_regs.h"
#include "link_pair.h"
#include "register_map.h"

namespace tb {

namespace {

#if TB_REGS_KNOWN
constexpr unsigned kTxProtocolErrors = CLL_CNT_TX_PROTOCOL_ERRORS;
constexpr unsigned kRxProtocolErrors = CLL_CNT_RX_PROTOCOL_ERRORS;
#else
constexpr unsigned kTxProtocolErrors = 0, kRxProtocolErrors = 0;
#endif

bool read_count(LinkPair& pair, int side, unsigned index, uint32_t* value) {
  bool error = false;
  *value = 0;
  return regs::kKnown && pair.apb_read(side, regs::counter(index), value, &error) && !error;
}

}  // namespace

// A's flit at the window's middle number below the wrap is lost, and so is its
// first replay. B stores what follows and cannot release, so its ack stays put
// while A fills the whole window across 1023 to 0 and then sends idle flits.
// The re-NAK brings the flit back, B releases the stored run, and the acks
// that follow land on both sides of the wrap.
int test_window_wrap(Checks& checks, uint64_t seed, bool trace) {
  PairOptions options;
  options.seed = seed;
  options.trace = trace;
  options.trace_prefix = "window_wrap";
  std::mt19937_64 skew_rng(seed * 7919 + 17);
  for (auto& per_side : options.skew)
    for (auto& skew : per_side) skew = int(skew_rng() % 17);
  LinkPair pair(checks, options);
  const int depth = options.replay_depth;
  const uint16_t target = uint16_t(cll_ref::kSeqSpace - depth / 2);
  const uint16_t window_end = cll_ref::seq_add(target, depth - 1);

  pair.run_cycles(8);
  pair.set_lane_reset(0, false);
  pair.set_lane_reset(1, false);
  pair.run_cycles(3);
  pair.set_core_reset(0, false);
  pair.set_core_reset(1, false);
  if (!pair.wait_link_up(300000, "training")) return 1;

  for (auto& per_side : pair.source)
    for (auto& source : per_side) {
      source.config = SourceConfig();
      source.config.enabled = true;
    }
  pair.set_ready_prob(1.0);

  // The first copy and the first replay of the target are lost, and so is
  // every later replay until A's window is full. At x2 the re-NAK at the
  // default interval brings the target back before A can fill the window.
  uint64_t new_flits = 0;
  int copies = 0;
  bool full_seen = false;
  pair.corrupt_hook = [&](const FlitInfo& info) {
    if (info.side != 0 || !info.lcw.is_data) return false;
    if (info.is_new) new_flits++;
    if (info.lcw.seq != target || (copies == 0 && (!info.is_new || new_flits < 512))) return false;
    copies++;
    return copies <= 2 || !full_seen;
  };

  // A's window as A can know it: acks count once their flit has reached A
  struct AckArrival {
    uint64_t time;
    uint16_t ack;
  };
  std::deque<AckArrival> acks_on_way;
  const uint64_t flit = cases::flit_time_ps(pair.monitor[0].width());
  uint16_t ack_at_a = 1023;
  int most_outstanding = 0;
  uint64_t idle_at_full = 0, full_since = 0, full_flit_times = 0;
  bool ack_below_wrap = false, ack_above_wrap = false;
  uint64_t resend_end = 0;  // last word of the copy that got through
  pair.flit_observer = [&](const FlitInfo& info, bool corrupted, uint64_t received) {
    if (info.side == 1) {
      acks_on_way.push_back({received, info.lcw.ack});
      if (full_seen && cll_ref::seq_diff(info.lcw.ack, target) < depth) {
        if (info.lcw.ack >= target) ack_below_wrap = true;
        else if (ack_below_wrap) ack_above_wrap = true;
      }
      return;
    }
    while (!acks_on_way.empty() && acks_on_way.front().time < info.first_time) {
      ack_at_a = acks_on_way.front().ack;
      acks_on_way.pop_front();
    }
    if (info.is_replay) {
      if (info.lcw.seq == target && copies >= 3 && !corrupted && !resend_end) resend_end = info.time;
      return;
    }
    uint16_t next = info.lcw.is_data ? cll_ref::seq_add(info.lcw.seq, 1) : info.lcw.seq;
    int outstanding = cll_ref::seq_diff(next, cll_ref::seq_add(ack_at_a, 1));
    most_outstanding = std::max(most_outstanding, outstanding);
    if (outstanding == depth && copies > 0) {
      if (!full_seen) full_since = info.first_time;
      full_seen = true;
      if (!info.lcw.is_data) idle_at_full++;
      full_flit_times = (info.time - full_since) / flit;
    }
  };

  bool released = pair.run_until([&] { return ack_above_wrap; }, 200000);
  pair.run_cycles(2000);
  pair.corrupt_hook = nullptr;
  pair.flit_observer = nullptr;

  // Idle flits while full. B NAKs the target again no sooner than one re-NAK
  // interval I (the register value plus three flit times) after the copy of
  // its first NAK, and A fills the window in REPLAY_DEPTH + 1 flit times from
  // the target, its first replay included. The window opens one round trip
  // after the copy that gets through, so A must send an idle flit in every
  // flit time until then, less the last data flit, that copy and one for the
  // flit boundaries.
  const double round_trip = pair.rtt_samples ? double(pair.rtt_min) : 0;
  const int width = pair.monitor[1].width();
  const uint64_t three_flits = width >= 8 ? 5 : width == 4 ? 9 : width == 2 ? 18 : 35;
  const double interval = double(CLL_RENAK_INTERVAL_RESET + three_flits) * double(kCorePeriod);
  int64_t from_interval = int64_t((interval + round_trip) / double(flit)) - (depth + 1) - 3;
  int64_t from_resend =
      resend_end && full_seen ? int64_t((double(resend_end) + round_trip - double(full_since)) / double(flit)) - 3 : 0;
  int64_t least_idle = std::max<int64_t>({from_interval, from_resend, 0});

  char text[520];
  std::snprintf(text, sizeof(text), "flit %u sent %d times, the first two and those before the window was full lost",
                target, copies);
  checks.check(copies >= 3, "target flit lost and replayed", text);
  std::snprintf(text, sizeof(text),
                "at most %d flits outstanding at A (REPLAY_DEPTH %d), full from %u to %u for %llu flit times, "
                "%llu idle flits sent while full, expected at least N = max(0, floor((re-NAK interval %.1f ns + "
                "round trip %.1f ns) / flit time %.0f ns) - %d - 3 = %lld, floor((resend at %.1f ns + round trip - "
                "full at %.1f ns) / flit time) - 3 = %lld) = %lld",
                most_outstanding, depth, target, window_end, (unsigned long long)full_flit_times,
                (unsigned long long)idle_at_full, interval / 1000, round_trip / 1000, double(flit) / 1000, depth + 1,
                (long long)from_interval, double(resend_end) / 1000, double(full_since) / 1000,
                (long long)from_resend, (long long)least_idle);
  checks.check(full_seen && resend_end && pair.rtt_samples && most_outstanding == depth &&
                   int64_t(idle_at_full) >= least_idle,
               "window full across the wrap", text);
  std::snprintf(text, sizeof(text), "B acked %u to 1023 %s, then 0 to %u %s", target,
                ack_below_wrap ? "seen" : "not seen", window_end, ack_above_wrap ? "seen" : "not seen");
  checks.check(released && ack_below_wrap && ack_above_wrap, "acks on both sides of the wrap", text);

  uint32_t tx_errors = 0, rx_errors = 0;
  bool readable = read_count(pair, 0, kTxProtocolErrors, &tx_errors) &&
                  read_count(pair, 1, kRxProtocolErrors, &rx_errors);
  std::snprintf(text, sizeof(text), "A transmit %u, B receive %u%s", tx_errors, rx_errors,
                readable ? "" : ", counters not readable");
  checks.check(readable && tx_errors == 0 && rx_errors == 0, "protocol errors", text);

  pair.drain(300000);
  pair.finish();
  return 0;
}

}  // namespace tb
