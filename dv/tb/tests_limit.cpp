// Replay limit at zero: one lost flit, then delivery without further retrains

#include <cstdio>

#include "case_tests.h"
#include "register_map.h"

namespace tb {

using namespace cases;

int test_limit_zero(Checks& checks, uint64_t seed, bool trace, bool renak_off) {
  const std::string name = renak_off ? "limit_zero_renak_off" : "limit_zero";
  LinkPair pair(checks, options(seed, trace, name));
  if (!bring_up(pair, "training")) return 1;

  bool written = write_reg(pair, 0, CLL_REG_REPLAY_LIMIT, 0);
  if (renak_off) written = written && write_reg(pair, 0, CLL_REG_RENAK_INTERVAL, 0);
  checks.check(written, "registers", std::string("A REPLAY_LIMIT 0") + (renak_off ? ", RENAK_INTERVAL 0" : ""));

  uint32_t retrains_before = 0, replays_before = 0;
  bool readable = read_count(pair, 0, CLL_CNT_LT_RETRAINS, &retrains_before) &&
                  read_count(pair, 0, CLL_CNT_TX_REPLAY_FLITS, &replays_before);

  // New data flit 20 fails once at B
  constexpr int kTarget = 20;
  constexpr uint64_t kMessages = 100;
  int copies = 0;
  bool damaged = false;
  pair.corrupt_hook = [&](const FlitInfo& info) {
    if (info.side != 0 || !info.lcw.is_data || info.lcw.seq != kTarget) return false;
    copies++;
    if (damaged || !info.is_new) return false;
    damaged = true;
    return true;
  };

  // A hundred messages from A, spread over the channels, and a few from B
  for (int side = 0; side < kSides; side++)
    for (int vc = 0; vc < kChannels; vc++) {
      SourceConfig& config = pair.source[side][vc].config;
      config = SourceConfig();
      config.enabled = true;
      config.max_messages = side ? 2 : kMessages / kChannels + (uint64_t(vc) < kMessages % kChannels ? 1 : 0);
    }
  pair.set_ready_prob(1.0);

  auto delivered = [&] {
    uint64_t count = 0;
    for (int vc = 0; vc < kChannels; vc++) count += pair.board[0][vc].delivered;
    return count;
  };
  bool done = pair.run_until([&] { return delivered() >= kMessages; }, 30000);
  uint64_t trainings = pair.monitor[0].trainings;
  pair.run_cycles(10000);
  bool quiet = pair.monitor[0].trainings == trainings && pair.link_up();
  pair.corrupt_hook = nullptr;

  uint32_t retrains = 0, replays = 0;
  readable = readable && read_count(pair, 0, CLL_CNT_LT_RETRAINS, &retrains) &&
             read_count(pair, 0, CLL_CNT_TX_REPLAY_FLITS, &replays);
  retrains -= retrains_before;
  replays -= replays_before;

  char text[200];
  std::snprintf(text, sizeof(text), "flit %d damaged %s and sent %d times, %llu of %llu messages delivered", kTarget,
                damaged ? "once" : "never", copies, (unsigned long long)delivered(), (unsigned long long)kMessages);
  checks.check(damaged && done, "delivery within 30,000 cycles", text);

  // The first counted resend reaches the limit, the retrain drops it, and the
  // go-back-N of the resume delivers the flit without counting
  std::snprintf(text, sizeof(text), "A LT_RETRAINS %u, TX_REPLAY_FLITS %u, expected 1 retrain and at least 1 replay",
                retrains, replays);
  checks.check(readable && retrains == 1 && replays >= 1, "one retrain", text);
  checks.check(quiet, "link stays up", "no training in 10,000 cycles after delivery");

  write_reg(pair, 0, CLL_REG_REPLAY_LIMIT, CLL_REPLAY_LIMIT_RESET);
  if (renak_off) write_reg(pair, 0, CLL_REG_RENAK_INTERVAL, CLL_RENAK_INTERVAL_RESET);
  pair.drain(100000);
  pair.finish();
  return 0;
}

}  // namespace tb
