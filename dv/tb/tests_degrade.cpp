// Width degrade under traffic with lanes reversed, lanes failing one after another

#include <cstdio>

#include "case_tests.h"
#include "cll_regs.h"
#include "register_map.h"

namespace tb {
namespace {

using namespace cases;

std::string lanes_text(const std::vector<int>& lanes) {
  std::string text;
  for (int lane : lanes) text += (text.empty() ? "" : ",") + std::to_string(lane);
  return "(" + text + ")";
}

struct Counts {
  uint32_t degrades = 0, retrains = 0, lock_losses = 0, protocol = 0;
  bool valid = false;
};

Counts read_counts(LinkPair& pair, int side) {
  Counts counts;
  counts.valid = read_count(pair, side, CLL_CNT_LT_DEGRADES, &counts.degrades) &&
                 read_count(pair, side, CLL_CNT_LT_RETRAINS, &counts.retrains) &&
                 read_count(pair, side, CLL_CNT_LT_LOCK_LOSSES, &counts.lock_losses) &&
                 read_count(pair, side, CLL_CNT_TX_PROTOCOL_ERRORS, &counts.protocol);
  return counts;
}

// Width, reversal and locked lanes of each side over APB against the lane rules
void check_lanes(LinkPair& pair, Checks& checks, const std::string& step, const LaneView view[kSides],
                 const bool working[kSides][kLanes]) {
  for (int side = 0; side < kSides; side++) {
    Status status = read_status(pair, side);
    const LaneView& expect = view[side];
    unsigned need = 0, lost = 0;
    for (int lane : expect.rx_map) need |= 1u << lane;
    for (int lane = 0; lane < kLanes; lane++)
      if (!working[side][lane]) lost |= 1u << lane;
    bool ok = status.valid && status.state == 4 && status.width == unsigned(expect.width) &&
              (status.lanes_locked & need) == need && (status.lanes_locked & lost) == 0;
    // Reversal needs two lanes to compare
    if (expect.width >= 2) ok = ok && status.reversed == expect.reversed;
    // The wire shows the partner's transmit width
    ok = ok && pair.monitor[1 - side].width() == expect.width;
    char text[240];
    std::snprintf(text, sizeof(text), "%s; expected active x%d, reversed %d, receive lanes %s locked, lost 0x%02x not",
                  describe(status).c_str(), expect.width, int(expect.reversed), lanes_text(expect.rx_map).c_str(),
                  lost);
    checks.check(ok, "lanes " + step + " " + side_name(side), text);
  }
}

int run_degrade(Checks& checks, uint64_t seed, bool trace, const std::string& name, int steps) {
  PairOptions setup = options(seed, trace, name);
  setup.reversed[0] = true;
  setup.reversed[1] = true;
  LinkPair pair(checks, setup);
  if (!bring_up(pair, "training")) return 1;

  int wiring[kSides][kLanes];
  bool working[kSides][kLanes];
  for (int side = 0; side < kSides; side++)
    for (int lane = 0; lane < kLanes; lane++) {
      wiring[side][lane] = pair.channel[side].lane_map[lane];
      working[side][lane] = true;
    }
  LaneView view[kSides];
  expected_lanes(wiring, working, kLanes, view);
  check_lanes(pair, checks, "x" + std::to_string(kLanes), view, working);

  Counts before[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
  for (int side = 0; side < kSides; side++) write_reg(pair, side, CLL_REG_IRQ_STATUS, CLL_IRQ_ALL);
  traffic(pair, 0.8, 0.9);
  pair.run_cycles(5000);

  int last_width = view[0].width;
  for (int step = 1; step <= steps; step++) {
    // Fail the lane that carries the last logical lane of the width into B
    int lane = view[1].rx_map.back();
    uint64_t trainings[kSides] = {pair.monitor[0].trainings, pair.monitor[1].trainings};
    pair.channel[0].lost[lane] = true;
    working[1][lane] = false;
    expected_lanes(wiring, working, kLanes, view);
    std::string label = "step " + std::to_string(step) + " x" + std::to_string(view[0].width);
    checks.note("step " + std::to_string(step) + ": B receive lane " + std::to_string(lane) +
                " lost at x" + std::to_string(last_width) + ", expecting x" + std::to_string(view[0].width) +
                ", A receives on " + lanes_text(view[0].rx_map) + ", B on " + lanes_text(view[1].rx_map));

    bool up = wait_retrained(pair, trainings, 4 * kTrainCycles);
    checks.check(up, "retrain " + label,
                 up ? "both directions trained again" : "no training after the lane loss");
    if (!up) break;
    pair.run_cycles(2000);
    check_lanes(pair, checks, label, view, working);

    // Degrade counts only a drop below the width last run at; every step is a retrain and a lock loss at B
    bool narrower = view[0].width < last_width;
    Counts now[kSides] = {read_counts(pair, 0), read_counts(pair, 1)};
    for (int side = 0; side < kSides; side++) {
      uint32_t degrades = now[side].degrades - before[side].degrades;
      uint32_t retrains = now[side].retrains - before[side].retrains;
      uint32_t locks = now[side].lock_losses - before[side].lock_losses;
      bool ok = now[side].valid && degrades == (narrower ? 1u : 0u) && retrains >= 1 && now[side].protocol == 0 &&
                locks == (side == 1 ? 1u : 0u);
      char text[200];
      std::snprintf(text, sizeof(text),
                    "degrades +%u (expected %d), retrains +%u, lock losses +%u (expected %d), transmit protocol errors %u", degrades,
                    narrower ? 1 : 0, retrains, locks, side, now[side].protocol);
      checks.check(ok, "counters " + label + " " + side_name(side), text);

      // The degrade interrupt status bit, cleared again for the next step
      uint32_t irq = 0;
      bool readable = read_reg(pair, side, CLL_REG_IRQ_STATUS, &irq);
      checks.check(readable && ((irq & CLL_IRQ_DEGRADE) != 0) == narrower, "degrade interrupt " + label + " " +
                   side_name(side), "IRQ_STATUS " + hex(irq));
      write_reg(pair, side, CLL_REG_IRQ_STATUS, CLL_IRQ_ALL);
      before[side] = now[side];
    }
    last_width = view[0].width;
    pair.run_cycles(5000);
  }

  pair.run_cycles(5000);
  pair.drain(400000);
  pair.finish();
  return 0;
}

}  // namespace

int test_degrade(Checks& checks, uint64_t seed, bool trace) {
  // At MAX_LANES 4: x4, then x2 on three lanes, x2 again on two after a lane of the
  // width fails, then x1. At MAX_LANES 8 one lost lane takes x8 to x4, and at 2 one
  // takes x2 to x1.
  return run_degrade(checks, seed, trace, "degrade", kLanes == 4 ? 3 : 1);
}

}  // namespace tb
