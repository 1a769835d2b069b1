// Shared steps of the rate, degrade, retrain, fresh and first-cycle tests

#include <algorithm>
#include <cstdio>

#include "case_tests.h"
#include "cll_regs.h"
#include "register_map.h"

namespace tb {
namespace cases {

PairOptions options(uint64_t seed, bool trace, const std::string& name) {
  PairOptions result;
  result.seed = seed;
  result.trace = trace;
  result.trace_prefix = name;
  std::mt19937_64 rng(seed * 7919 + 17);
  for (auto& per_side : result.skew)
    for (auto& skew : per_side) skew = int(rng() % 17);
  return result;
}

bool bring_up(LinkPair& pair, const std::string& name) {
  pair.run_cycles(8);
  pair.set_lane_reset(0, false);
  pair.set_lane_reset(1, false);
  pair.run_cycles(3);
  pair.set_core_reset(0, false);
  pair.set_core_reset(1, false);
  return pair.wait_link_up(kTrainCycles, name);
}

void traffic(LinkPair& pair, double valid_prob, double ready_prob) {
  for (int side = 0; side < kSides; side++)
    for (int vc = 0; vc < kChannels; vc++) {
      SourceConfig& config = pair.source[side][vc].config;
      config = SourceConfig();
      config.enabled = true;
      config.valid_prob = valid_prob;
      if (valid_prob < 1.0) {
        config.null_slot_prob = 0.1;
        config.empty_last_prob = 0.05;
        config.message_gap_max = 4;
      }
    }
  pair.set_ready_prob(ready_prob);
}

std::string side_name(int side) { return side ? "B" : "A"; }

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%08x", value);
  return text;
}

bool read_reg(LinkPair& pair, int side, uint16_t address, uint32_t* value) {
  bool error = false;
  *value = 0;
  return regs::kKnown && pair.apb_read(side, address, value, &error) && !error;
}

bool write_reg(LinkPair& pair, int side, uint16_t address, uint32_t value, uint8_t strobe) {
  bool error = false;
  return regs::kKnown && pair.apb_write(side, address, value, strobe, &error) && !error;
}

bool read_count(LinkPair& pair, int side, unsigned index, uint32_t* value) {
  return read_reg(pair, side, regs::counter(index), value);
}

Status read_status(LinkPair& pair, int side) {
  Status status;
  uint32_t value = 0;
  status.valid = read_reg(pair, side, CLL_REG_STATUS, &value);
  status.state = (value & CLL_STATUS_STATE_MASK) >> CLL_STATUS_STATE_SHIFT;
  status.width = 1u << ((value & CLL_STATUS_WIDTH_LOG2_MASK) >> CLL_STATUS_WIDTH_LOG2_SHIFT);
  status.reversed = (value & CLL_STATUS_LANES_REVERSED_MASK) != 0;
  status.lanes_locked = (value & CLL_STATUS_LANE_LOCKED_MASK) >> CLL_STATUS_LANE_LOCKED_SHIFT;
  return status;
}

std::string describe(const Status& status) {
  if (!status.valid) return "STATUS not readable";
  char text[120];
  std::snprintf(text, sizeof(text), "state %u, x%u, reversed %d, lanes locked 0x%02x", status.state, status.width,
                int(status.reversed), status.lanes_locked);
  return text;
}

void expected_lanes(const int wiring[kSides][kLanes], const bool working[kSides][kLanes], int cap,
                    LaneView view[kSides]) {
  // partner_lane[s][p]: the partner lane that arrives on our lane p
  int partner_lane[kSides][kLanes];
  for (int side = 0; side < kSides; side++)
    for (int lane = 0; lane < kLanes; lane++) partner_lane[1 - side][wiring[side][lane]] = lane;

  for (int side = 0; side < kSides; side++) {
    int partner = 1 - side;
    std::vector<int> usable;
    for (int lane = 0; lane < kLanes; lane++)
      if (working[side][lane] && working[partner][partner_lane[side][lane]]) usable.push_back(lane);
    int count = std::min(int(usable.size()), cap);
    int width = 0;
    for (int w = 1; w <= count; w *= 2) width = w;
    LaneView& out = view[side];
    out.width = width;
    out.tx_map.assign(usable.begin(), usable.begin() + width);

    // The partner's logical lane l comes in on the usable lane with the l-th smallest partner number
    std::vector<std::pair<int, int>> by_partner;
    for (int lane : usable) by_partner.push_back({partner_lane[side][lane], lane});
    std::sort(by_partner.begin(), by_partner.end());
    out.rx_map.clear();
    for (int l = 0; l < width; l++) out.rx_map.push_back(by_partner[size_t(l)].second);
    out.reversed = width >= 2 && out.rx_map[0] > out.rx_map[1];
  }
}

bool wait_retrained(LinkPair& pair, const uint64_t trainings[kSides], uint64_t max_cycles) {
  return pair.run_until(
      [&] {
        return pair.monitor[0].trainings > trainings[0] && pair.monitor[1].trainings > trainings[1] &&
               pair.link_up();
      },
      max_cycles);
}

void TrainingTrace::word(int side, const LaneWord& word, uint64_t now) {
  cll_ref::TsWord ts;
  if (!cll_ref::ts_parse(word.data(), &ts)) return;
  uint32_t key = uint32_t(ts.type) | uint32_t(ts.flags) << 8 | uint32_t(ts.width) << 16 | uint32_t(ts.expected_seq) << 20;
  if (key == last_[side] || lines_ >= limit) return;
  last_[side] = key;
  lines_++;
  static const char* types[] = {"?", "lock", "config", "start"};
  char text[160];
  std::snprintf(text, sizeof(text), "%.3f us %s sends %s, flags 0x%x, width %d, E %d", double(now) * 1e-6,
                side_name(side).c_str(), types[ts.type < 4 ? ts.type : 0], ts.flags, ts.width, ts.expected_seq);
  checks_.note(text);
}

uint64_t flit_time_ps(int width) { return uint64_t(cll_ref::kSegments / std::max(width, 1)) * kLanePeriod; }

}  // namespace cases
}  // namespace tb
