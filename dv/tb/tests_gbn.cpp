// Go-back-N passes over a receiver that misses one flit, against the NAK bounds

#include <cstdio>

#include "case_tests.h"
#include "cll_regs.h"
#include "nak_bound.h"
#include "register_map.h"

namespace tb {
namespace {

bool names(const cll_ref::Lcw& lcw, int seq) { return lcw.nak_seq != lcw.ack && lcw.nak_seq == seq; }

double to_cycles(uint64_t ps) { return double(ps) / double(kCorePeriod); }

}  // namespace

// A loses flit X and every resend of it up to the head of the go-back-N that
// B's reorder overflow asks for, so the pass goes by B while X is missing. With
// lose_renewal, the first selective NAK of X after the pass starts is lost too,
// and X must come back through the re-NAK counter, or through A's replay timer
// when renak_off clears B's RENAK_INTERVAL.
int test_gbn_pass(Checks& checks, uint64_t seed, bool trace, bool lose_renewal, bool renak_off) {
  const std::string name = !lose_renewal ? "gbn_resend_lost" : renak_off ? "gbn_nak_lost_timer" : "gbn_nak_lost";
#if TB_B_REORDER_DEPTH < TB_REPLAY_DEPTH
  PairOptions options = cases::options(seed, trace, name);
  LinkPair pair(checks, options);
  checks.note("A built with REPLAY_DEPTH " + std::to_string(kReplayDepth[0]) + ", B with REORDER_DEPTH " +
              std::to_string(kReorderDepth[1]));
  if (!cases::bring_up(pair, "training")) return 1;

  uint64_t interval = CLL_RENAK_INTERVAL_RESET;
  const uint64_t timeout = CLL_REPLAY_TIMEOUT_RESET;
  if (renak_off) {
    interval = 0;
    uint32_t value = 1;
    bool written = cases::write_reg(pair, 1, CLL_REG_RENAK_INTERVAL, 0) &&
                   cases::read_reg(pair, 1, CLL_REG_RENAK_INTERVAL, &value);
    checks.check(written && value == 0, "re-NAK off at B", "RENAK_INTERVAL reads " + std::to_string(value));
  }
  cases::traffic(pair, 1.0, 1.0);
  pair.run_cycles(2000);
  const uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
  uint32_t renaks_before = 0, timeouts_before = 0;
  bool counters = cases::read_count(pair, 1, CLL_CNT_RX_RENAKS, &renaks_before) &&
                  cases::read_count(pair, 0, CLL_CNT_TX_REPLAY_TIMEOUTS, &timeouts_before);

  // Stimulus state, wire times in ps
  int target = -1;
  int copies_lost = 0;
  uint64_t first_lost = 0, last_lost = 0, pass_start = 0, good_copy = 0, covered = 0;
  bool pass_seen = false;
  bool nak_lost = false;
  uint64_t nak_lost_time = 0, next_nak = 0;
  int naks_after_loss = 0;

  pair.corrupt_hook = [&](const FlitInfo& info) {
    const cll_ref::Lcw& lcw = info.lcw;
    if (info.side == 0 && lcw.is_data) {
      if (target < 0) {
        if (!info.is_new) return false;
        target = lcw.seq;
        copies_lost = 1;
        first_lost = last_lost = info.time;
        return true;
      }
      if (!pass_seen && info.is_replay && lcw.seq == cll_ref::seq_add(uint16_t(target), 1)) {
        pass_seen = true;
        pass_start = info.time;
      }
      if (lcw.seq != target || good_copy) return false;
      if (!pass_seen) {
        copies_lost++;
        last_lost = info.time;
        return true;
      }
      good_copy = info.time;
      return false;
    }
    if (info.side == 1 && target >= 0 && names(lcw, target)) {
      if (nak_lost) {
        naks_after_loss++;
        if (!next_nak && !lcw.nak_gbn) next_nak = info.time;
      } else if (lose_renewal && pass_seen && !lcw.nak_gbn) {
        nak_lost = true;
        nak_lost_time = info.time;
        return true;
      }
    }
    return false;
  };

  NakBound naks(pair, 1, interval);
  pair.flit_observer = [&](const FlitInfo& info, bool corrupted, uint64_t received) {
    naks.observe(info, corrupted, received);
    if (info.side == 1 && good_copy && !covered && cll_ref::seq_diff(info.lcw.ack, uint16_t(target)) < cll_ref::kSeqHalf)
      covered = info.time;
  };

  bool done = pair.run_until([&] { return covered != 0; }, 200000);
  pair.corrupt_hook = nullptr;

  char text[320];
  std::snprintf(text, sizeof(text),
                "flit %d: the first copy and %d resends lost, the last %.0f cycles after the first, and the replay "
                "of the next flit %.0f cycles after the first starts the pass",
                target, copies_lost - 1, to_cycles(last_lost - first_lost),
                pass_start ? to_cycles(pass_start - first_lost) : -1.0);
  checks.check(target >= 0 && pass_seen && copies_lost >= 2, "go-back-N pass with the flit missing", text);
  std::snprintf(text, sizeof(text), "first good copy of %d sent %.0f cycles after the pass started, acked by B: %s",
                target, good_copy && pass_start ? to_cycles(good_copy - pass_start) : -1.0, done ? "yes" : "no");
  checks.check(done && good_copy > pass_start, "missing flit recovered", text);

  pair.drain(300000);
  pair.flit_observer = nullptr;
  naks.finish();

  // NAKs of the missing flit
  const NakBound::Record* record = target >= 0 ? naks.find(uint16_t(target)) : nullptr;
  if (record) {
    std::printf("MEASURED %s: NAKs of flit %d at B, %s\n", name.c_str(), target, naks.describe(*record).c_str());
    checks.check(record->gbn >= 1, "go-back-N NAK of the missing flit",
                 std::to_string(record->gbn) + " go-back-N NAKs named it after B's reorder overflow");
    checks.check(record->ok, "NAK bound of the missing flit", naks.describe(*record));
  } else {
    checks.check(false, "NAK bound of the missing flit", "B never NAKed flit " + std::to_string(target));
  }

  // Every number B NAKed in the run
  std::snprintf(text, sizeof(text),
                "%zu numbers NAKed by B, %llu selective and %llu go-back-N NAKs, at most %d and %d for one number, "
                "%llu over the bound",
                naks.closed.size(), (unsigned long long)naks.selective_sent, (unsigned long long)naks.gbn_sent,
                naks.selective_max, naks.gbn_max, (unsigned long long)naks.violations);
  std::printf("MEASURED %s: %s\n", name.c_str(), text);
  for (const auto& line : naks.violation_text) checks.note("over the bound: " + line);
  checks.check(naks.violations == 0, "NAK bound of every number", text);

  if (lose_renewal) {
    checks.check(nak_lost, "selective NAK lost during the pass",
                 nak_lost ? "lost at " + std::to_string(to_cycles(nak_lost_time - pass_start)) + " cycles into the pass"
                          : "B sent no selective NAK of the flit after the pass started");
    if (!renak_off) {
      // The re-NAK is due 4Q + 1 to 5Q cycles after the lost NAK, reaches the
      // NAK output 2 cycles later and leaves on the next outgoing flit, or the
      // one after at x8 because of the hold after each NAK. Q is a quarter of
      // I, the register value plus three flit times of the trained width. A
      // good copy that comes first ends the wait as well.
      uint64_t end = next_nak;
      if (good_copy > nak_lost_time && (!end || good_copy < end)) end = good_copy;
      double wait = end ? to_cycles(end - nak_lost_time) : -1.0;
      const int width = pair.monitor[1].width();
      const uint64_t three_flits = width >= 8 ? 5 : width == 4 ? 9 : width == 2 ? 18 : 35;
      const uint64_t quarter = (interval + three_flits + 3) / 4;
      const double flits = width >= 8 ? 2.0 : 1.0;
      double limit = double(5 * quarter + 3 + NakBound::kSlackCycles) +
                     flits * to_cycles(cases::flit_time_ps(width));
      std::snprintf(text, sizeof(text),
                    "%s of %d %.0f cycles after the lost NAK (at most 5Q + 3 + %llu + %.0f flit times = %.0f, x%d, "
                    "I %llu)",
                    end && end == next_nak ? "next selective NAK" : "good copy", target, wait,
                    (unsigned long long)NakBound::kSlackCycles, flits, limit, width,
                    (unsigned long long)(interval + three_flits));
      std::printf("MEASURED %s: %s\n", name.c_str(), text);
      checks.check(end && wait <= limit, "re-NAK after the lost NAK", text);
    } else {
      // With re-NAK off only A's replay timer is left, which restarts at each
      // resend of the oldest unacknowledged flit
      double wait = good_copy ? to_cycles(good_copy - last_lost) : -1.0;
      double limit = double(timeout) + 32.0;
      std::snprintf(text, sizeof(text),
                    "good copy of %d sent %.0f cycles after its last lost resend (at most %.0f, REPLAY_TIMEOUT %llu), "
                    "%d NAKs of it after the lost one",
                    target, wait, limit, (unsigned long long)timeout, naks_after_loss);
      std::printf("MEASURED %s: %s\n", name.c_str(), text);
      checks.check(good_copy && wait <= limit && naks_after_loss == 0, "timer replay after the lost NAK", text);
      uint32_t timeouts = 0;
      bool readable = counters && cases::read_count(pair, 0, CLL_CNT_TX_REPLAY_TIMEOUTS, &timeouts);
      checks.check(readable && timeouts > timeouts_before, "counter replay timeouts",
                   "A " + std::to_string(timeouts - timeouts_before) + " during the case, expected at least 1");
    }
  }

  uint32_t renaks = 0;
  if (counters && cases::read_count(pair, 1, CLL_CNT_RX_RENAKS, &renaks))
    checks.note("B counted " + std::to_string(renaks - renaks_before) + " re-NAKs during the case");
  checks.check(pair.monitor[0].trainings == trainings[0] && pair.monitor[1].trainings == trainings[1], "no retrain",
               std::to_string(pair.monitor[0].trainings - trainings[0]) + " trainings A->B during the case");
  pair.finish();
#else
  checks.check(false, name, "needs B with REORDER_DEPTH below A's REPLAY_DEPTH (CLL_PARAMS_B)");
  (void)seed;
  (void)trace;
  (void)lose_renewal;
  (void)renak_off;
#endif
  return 0;
}

}  // namespace tb
