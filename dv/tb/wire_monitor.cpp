// Lane word decoder at a sender's PHY transmit port

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "harness.h"

namespace tb {

WireMonitor::WireMonitor() { std::memset(flit_, 0, sizeof(flit_)); }

void WireMonitor::setup(int side, int replay_depth, int num_vc) {
  side_ = side;
  num_vc_ = num_vc;
  wire = cll_ref::WireChecker(replay_depth);
  pack = std::make_unique<cll_ref::PackChecker>(num_vc);
}

void WireMonitor::trace(const std::string& text, unsigned mask) {
  if (debug) std::printf("     [%s tx] %s, lanes 0x%x\n", side_ ? "B" : "A", text.c_str(), mask);
}

void WireMonitor::error(const std::string& text) {
  errors++;
  if (on_error) on_error(side_, text);
}

void WireMonitor::column(const LaneWord words[kLanes], unsigned valid_mask, uint64_t column_id,
                         uint64_t now) {
  if (mode_ == Mode::kFlits)
    for (bool& known : index_known_) known = false;
  if (mode_ == Mode::kTraining) {
    bool was_started = start_seen_;
    training_column(words, valid_mask);
    if (!(was_started && mode_ == Mode::kFlits)) return;
  }

  // A gap inside a flit only comes from a flush or a reset, which drops the flit
  if (valid_mask == 0) {
    gaps++;
    dry_pending_ = true;
    if (!columns_.empty()) {
      cut_flits++;
      cut_pending_ = true;
      columns_.clear();
      column_masks_.clear();
    }
    return;
  }
  unsigned flit_mask = 0;
  for (int lane : flit_lanes_) flit_mask |= 1u << lane;
  if (valid_mask != flit_mask) {
    // Lanes changed, so training has started again
    trace("lanes changed while sending flits", valid_mask);
    if (!columns_.empty()) cut_flits++;
    cut_pending_ = false;
    dry_pending_ = false;
    remnant_mask_ = flit_mask;
    columns_.clear();
    column_masks_.clear();
    mode_ = Mode::kTraining;
    start_seen_ = false;
    training_column(words, valid_mask);
    return;
  }

  std::array<LaneWord, kLanes> stored;
  for (int lane = 0; lane < kLanes; lane++) stored[size_t(lane)] = words[lane];
  if (columns_.empty()) {
    first_column_ = column_id;
    first_time_ = now;
  }
  columns_.push_back(stored);
  column_masks_.push_back(valid_mask);
  last_column_ = column_id;
  last_time_ = now;
  if (int(columns_.size()) * width_ == cll_ref::kSegments) finish_flit();
}

void WireMonitor::quiet_column() {
  remnant_mask_ = 0;
  for (bool& known : index_known_) known = false;
}

void WireMonitor::training_column(const LaneWord words[kLanes], unsigned valid_mask) {
  if (valid_mask == 0) {
    remnant_mask_ = 0;
    for (bool& known : index_known_) known = false;
    return;
  }
  std::vector<int> starts;
  bool other_training = false, not_training = false;
  unsigned other_words = 0;
  uint8_t flags = 0;
  int start_width = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    if (!((valid_mask >> lane) & 1)) {
      index_known_[lane] = false;
      continue;
    }
    cll_ref::TsWord ts;
    if (!cll_ref::ts_parse(words[lane].data(), &ts)) {
      not_training = true;
      other_words |= 1u << lane;
      index_known_[lane] = false;
      continue;
    }
    training_word(lane, words[lane].data(), ts);
    flags |= ts.flags;
    if (ts.type == cll_ref::kTsStart) {
      starts.push_back(lane);
      start_width = ts.width;
    }
    else
      other_training = true;
  }
  if (flags && on_training_flags) on_training_flags(side_, flags);

  if (!starts.empty() && !not_training) {
    if (!start_seen_) trace("start marker", valid_mask);
    start_seen_ = true;
    start_width_ = start_width;
    return;
  }
  if (!start_seen_) {
    // Outside a flit a lane sends training words or nothing. The lanes of a flit
    // stream may still carry its words as it ends, until the lanes fall quiet.
    if (other_words & ~remnant_mask_) {
      char text[120];
      std::snprintf(text, sizeof(text), "lanes 0x%x sent words that are neither training words nor flit data",
                    other_words & ~remnant_mask_);
      error(text);
    }
    if (!not_training) remnant_mask_ = 0;
    return;
  }
  if (other_training && !not_training) {
    trace("training words after a start marker", valid_mask);
    start_seen_ = false;
    return;
  }

  // First column of the first flit: its lanes are the link width
  start_seen_ = false;
  flit_lanes_.clear();
  for (int lane = 0; lane < kLanes; lane++)
    if ((valid_mask >> lane) & 1) flit_lanes_.push_back(lane);
  width_ = int(flit_lanes_.size());
  if (width_ != start_width_)
    error("first flit on " + std::to_string(width_) + " lanes, start marker width " + std::to_string(start_width_));
  if (width_ != 1 && width_ != 2 && width_ != 4 && width_ != 8) {
    error("first flit on " + std::to_string(width_) + " lanes");
    return;
  }
  order_.clear();
  trace("first flit at x" + std::to_string(width_), valid_mask);
  mode_ = Mode::kFlits;
  cut_pending_ = false;
  dry_pending_ = false;
  remnant_mask_ = 0;
  trainings++;
  session_flits = 0;
  first_flit_pending_ = true;
  columns_.clear();
  column_masks_.clear();
  if (restart_pending) {
    wire.restart();
    pack = std::make_unique<cll_ref::PackChecker>(num_vc_);
    restart_pending = false;
    fresh_restarts++;
  }
}

// Fields of a training word that do not depend on the training state
void WireMonitor::training_word(int lane, const uint8_t* word, const cll_ref::TsWord& ts) {
  std::string bad;
  if (ts.type < cll_ref::kTsLock || ts.type > cll_ref::kTsStart) bad += " type " + std::to_string(ts.type);
  if (ts.lane != lane) bad += " lane " + std::to_string(ts.lane);
  if (ts.rx_lane_mask >> kLanes) bad += " rx_lane_mask " + std::to_string(ts.rx_lane_mask);
  if (ts.max_lanes != kLanes || ts.num_vc != num_vc_) bad += " sizes";
  if (ts.replay_log2 != replay_log2 || ts.reorder_log2 != reorder_log2) bad += " depths";
  if (ts.flags >> 3) bad += " flags " + std::to_string(ts.flags);
  if (ts.expected_seq >> 10) bad += " expected_seq " + std::to_string(ts.expected_seq);
  if (ts.type != cll_ref::kTsLock && (ts.width == 0 || ts.width > kLanes || (ts.width & (ts.width - 1))))
    bad += " width " + std::to_string(ts.width);
  for (int b = 21; b < 28; b++)
    if (word[b]) bad += " reserved byte " + std::to_string(b);
  if (index_known_[lane] && ts.index != uint16_t(index_[lane] + 1))
    bad += " index " + std::to_string(ts.index) + " after " + std::to_string(index_[lane]);
  index_known_[lane] = true;
  index_[lane] = ts.index;
  if (!bad.empty()) error("training word on lane " + std::to_string(lane) + ":" + bad);
}

bool WireMonitor::try_order(const std::vector<int>& order) {
  int width = int(order.size());
  for (size_t k = 0; k < columns_.size(); k++)
    for (int l = 0; l < width; l++) {
      int segment = cll_ref::lane_segment(l, int(k), width);
      std::memcpy(flit_ + cll_ref::kLaneBytes * segment, columns_[k][size_t(order[size_t(l)])].data(),
                  cll_ref::kLaneBytes);
    }
  return cll_ref::crc64_check(flit_);
}

// The transmit lane map is internal, so the logical order is found once per
// training as the one that gives a good CRC.
bool WireMonitor::find_order() {
  if (!order_.empty() && order_.size() == flit_lanes_.size() && try_order(order_)) return true;
  std::vector<int> order = flit_lanes_;
  std::sort(order.begin(), order.end());
  if (try_order(order)) {
    order_ = order;
    return true;
  }
  std::reverse(order.begin(), order.end());
  if (try_order(order)) {
    order_ = order;
    return true;
  }
  if (order.size() > 4) return false;
  std::sort(order.begin(), order.end());
  do {
    if (try_order(order)) {
      order_ = order;
      return true;
    }
  } while (std::next_permutation(order.begin(), order.end()));
  return false;
}

void WireMonitor::finish_flit() {
  if (!find_order()) {
    bool all_training = true;
    for (int lane : flit_lanes_)
      if (!cll_ref::ts_parse(columns_[0][size_t(lane)].data(), nullptr)) all_training = false;
    auto columns = columns_;
    auto masks = column_masks_;
    columns_.clear();
    column_masks_.clear();
    if (all_training) {
      trace("training words in place of a flit", masks.empty() ? 0 : masks[0]);
      mode_ = Mode::kTraining;
      start_seen_ = false;
      for (size_t k = 0; k < columns.size(); k++) {
        LaneWord words[kLanes];
        for (int lane = 0; lane < kLanes; lane++) words[lane] = columns[k][size_t(lane)];
        training_column(words, masks[k]);
        if (mode_ == Mode::kFlits) error("flit data right after training words inside a flit");
      }
      return;
    }
    error("flit with a bad CRC-64 under every lane order");
    return;
  }
  columns_.clear();
  column_masks_.clear();
  if (cut_pending_)
    error("a flit stopped part way and the next flit followed without training");
  else if (dry_pending_)
    error("the lanes of the width sent nothing for a lane cycle between flits and no training followed");
  cut_pending_ = false;
  dry_pending_ = false;

  cll_ref::Lcw lcw = cll_ref::lcw_get(flit_);
  uint64_t new_before = wire.new_flits(), resent_before = wire.resent_flits();
  std::string text;
  if (!wire.on_flit(flit_, &text)) error("protocol: " + text);
  bool is_new = lcw.is_data && wire.new_flits() > new_before;
  bool is_replay = wire.resent_flits() > resent_before;

  flits++;
  session_flits++;
  if (is_new) {
    new_data++;
    new_slots += lcw.slot_count;
    window_new_data++;
    window_slots += lcw.slot_count;
  }
  if (!lcw.is_data) idle++;
  if (is_replay) replays++;
  if (pack_enabled && (is_new || !lcw.is_data) && !pack->accept(flit_, &text)) {
    error("packing: " + text);
    pack_enabled = false;
  }
  if (first_flit_pending_) {
    first_flit_time = last_time_;
    first_flit_pending_ = false;
  }

  if (on_flit) {
    FlitInfo info;
    info.side = side_;
    info.is_new = is_new;
    info.is_replay = is_replay;
    info.lcw = lcw;
    info.flit = flit_;
    info.first_column = first_column_;
    info.last_column = last_column_;
    info.first_time = first_time_;
    info.time = last_time_;
    on_flit(info);
  }
}

}  // namespace tb
