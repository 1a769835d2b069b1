// One domain reset in mid-traffic, with APB and AXI accesses in the first cycle after it ends

#include <algorithm>
#include <cstdio>

#include "case_tests.h"
#include "cll_regs.h"
#include "register_map.h"

namespace tb {

using namespace cases;

int test_first_cycle(Checks& checks, uint64_t seed, bool trace, int side, bool core) {
  std::string name = std::string("first_cycle_") + (core ? "core_" : "lane_") + (side ? "b" : "a");
  std::string who = side_name(side);
  int partner = 1 - side;
  PairOptions setup = options(seed, trace, name);
  LinkPair pair(checks, setup);
  if (!bring_up(pair, "training")) return 1;
  traffic(pair, 0.8, 0.8);
  std::mt19937_64 rng(seed);
  pair.run_cycles(6000 + rng() % 3000);

  // Before a lane reset this side's sources pause, so its flit buffers are empty and its
  // credit is back when the reset ends. The other direction keeps running.
  if (!core) {
    for (int vc = 0; vc < kChannels; vc++) pair.source[side][vc].config.enabled = false;
    pair.run_cycles(3000);
  }
  uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
  uint64_t fresh_before = pair.monitor[0].fresh_restarts + pair.monitor[1].fresh_restarts;

  // First credit field of each channel from the partner after the reset, as it can arrive here at the earliest
  bool credit_seen[kChannels] = {};
  uint64_t credit_time[kChannels] = {};
  uint64_t delay = *std::min_element(pair.channel[partner].delay, pair.channel[partner].delay + kLanes);
  pair.corrupt_hook = [&](const FlitInfo& info) {
    if (info.side != partner || pair.monitor[partner].trainings <= trainings[partner]) return false;
    int vc = info.lcw.credit_vc;
    if (vc < kChannels && !credit_seen[vc]) {
      credit_seen[vc] = true;
      credit_time[vc] = info.time + delay;
    }
    return false;
  };

  uint64_t release = 0;
  if (core) {
    pair.set_core_reset(side, true);
    pair.access_now(side, nullptr);
    pair.run_cycles(40);
    pair.step_to_core_edge(side);
    pair.set_core_reset(side, false);
    release = pair.now();
    // The reset synchronizer takes two edges
    pair.step_to_core_edge(side);
    pair.step_to_core_edge(side);
  } else {
    pair.set_lane_reset(side, true);
    for (int i = 0; i < 30; i++) pair.step_to_lane_edge(side);
    pair.set_lane_reset(side, false);
    release = pair.now();
    pair.step_to_lane_edge(side);
    pair.step_to_lane_edge(side);
    pair.step_to_core_edge(side);
  }

  // First cycle after the reset ends: an ID read and a word offered on every channel
  ApbOp read;
  read.address = CLL_REG_ID;
  uint64_t beats[kChannels];
  for (int vc = 0; vc < kChannels; vc++) beats[vc] = pair.source[side][vc].accepted_beats;
  pair.access_now(side, &read);
  uint64_t first_cycle = pair.now();
  pair.step_to_core_edge(side);
  int taken = 0;
  for (int vc = 0; vc < kChannels; vc++) taken += pair.source[side][vc].accepted_beats > beats[vc];
  checks.note(std::string(core ? "core" : "lane") + " reset of " + who + " released at " +
              std::to_string(double(release) * 1e-6) + " us, first accesses at " +
              std::to_string(double(first_cycle) * 1e-6) + " us");

  // A core reset leaves no credit, so a word with kept slots waits for the channel's
  // first credit field. After a lane reset the ports run as before, within their credit.
  if (core)
    checks.check(taken == 0, "TREADY in the first cycle",
                 std::to_string(taken) + " of " + std::to_string(kChannels) +
                     " channels took a word with kept slots, expected none before a credit field");
  else
    checks.check(taken == kChannels, "TREADY in the first cycle",
                 std::to_string(taken) + " of " + std::to_string(kChannels) +
                     " channels took their word, expected all with credit and empty flit buffers");

  bool apb_done = pair.run_until([&read] { return read.done; }, 200);
  if (!apb_done) pair.apb[side].drop();
  char text[200];
  std::snprintf(text, sizeof(text), "ID read set up in the first cycle: %s, data 0x%08x, PSLVERR %d, %llu wait states",
                apb_done ? "completed" : "no PREADY", read.rdata, int(read.error),
                (unsigned long long)read.wait_cycles);
  checks.check(apb_done && !read.error && read.rdata == CLL_ID_VALUE && read.wait_cycles == 0,
               "APB in the first cycle", text);

  if (!core)
    for (int vc = 0; vc < kChannels; vc++) pair.source[side][vc].config.enabled = true;
  bool up = wait_retrained(pair, trainings, kTrainCycles);
  checks.check(up, "retrain after reset", up ? "both directions trained again" : "no new training");
  uint64_t fresh = pair.monitor[0].fresh_restarts + pair.monitor[1].fresh_restarts - fresh_before;
  checks.check(core ? fresh > 0 : fresh == 0, core ? "fresh restart" : "no fresh restart",
               std::to_string(fresh) + " sequence restarts seen on the wire");
  pair.run_cycles(8000);
  pair.corrupt_hook = nullptr;

  if (core) {
    int ok = 0;
    std::string detail;
    for (int vc = 0; vc < kChannels; vc++) {
      uint64_t accepted = 0;
      for (const SentMessage& message : pair.board[side][vc].sent)
        if (message.first_time > release) {
          accepted = message.first_time;
          break;
        }
      bool good = credit_seen[vc] && accepted > credit_time[vc];
      ok += good;
      char line[120];
      std::snprintf(line, sizeof(line), " ch%d first word %.3f us, first credit field %.3f us;", vc,
                    double(accepted) * 1e-6, credit_seen[vc] ? double(credit_time[vc]) * 1e-6 : -1.0);
      detail += line;
    }
    checks.check(ok == kChannels, "no word before credit", std::to_string(ok) + " of " +
                 std::to_string(kChannels) + " channels waited:" + detail);
  }

  pair.drain(300000);
  pair.finish();
  return 0;
}

}  // namespace tb
