// Traffic, scoreboard, APB, channel and PHY models of the link harness

#include "harness.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace tb {

// Checks

bool Checks::check(bool ok, const std::string& name, const std::string& detail) {
  if (ok) {
    passed_++;
    if (quiet_passes) return ok;
    std::printf("PASS %s%s%s\n", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
  } else {
    failed_++;
    std::printf("FAIL %s%s%s\n", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
  }
  std::fflush(stdout);
  return ok;
}

void Checks::note(const std::string& text) {
  std::printf("     %s\n", text.c_str());
  std::fflush(stdout);
}

// Message contents

namespace {
constexpr uint32_t kMagic = 0x4D4C4C43;  // "CLLM"

uint64_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdull;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ull;
  x ^= x >> 33;
  return x;
}
}  // namespace

std::vector<uint8_t> make_message(uint64_t seed, int side, int channel, uint32_t index, int slots) {
  std::vector<uint8_t> bytes(size_t(slots) * kSlotBytes);
  uint64_t state = mix(seed ^ (uint64_t(side) << 60) ^ (uint64_t(channel) << 52) ^ index);
  for (size_t i = 16; i < bytes.size(); i += 8) {
    state = mix(state + 0x9e3779b97f4a7c15ull);
    for (int b = 0; b < 8; b++) bytes[i + size_t(b)] = uint8_t(state >> (8 * b));
  }

  // Header: magic, side, channel, slots, index, then a check over everything else
  for (int b = 0; b < 4; b++) bytes[size_t(b)] = uint8_t(kMagic >> (8 * b));
  bytes[4] = uint8_t(side);
  bytes[5] = uint8_t(channel);
  bytes[6] = uint8_t(slots);
  bytes[7] = 0;
  for (int b = 0; b < 4; b++) bytes[8 + size_t(b)] = uint8_t(index >> (8 * b));
  seal_message(&bytes);
  return bytes;
}

void seal_message(std::vector<uint8_t>* bytes) {
  uint32_t check = cll_ref::crc32_zlib(bytes->data(), 12);
  if (bytes->size() > 16) check ^= cll_ref::crc32_zlib(bytes->data() + 16, bytes->size() - 16);
  for (int b = 0; b < 4; b++) (*bytes)[12 + size_t(b)] = uint8_t(check >> (8 * b));
}

MessageHeader parse_header(const uint8_t* slot0) {
  MessageHeader header;
  uint32_t magic = 0;
  for (int b = 0; b < 4; b++) magic |= uint32_t(slot0[b]) << (8 * b);
  if (magic != kMagic) return header;
  header.valid = true;
  header.side = slot0[4];
  header.channel = slot0[5];
  header.slots = slot0[6];
  for (int b = 0; b < 4; b++) header.index |= uint32_t(slot0[8 + b]) << (8 * b);
  return header;
}

std::string describe(const MessageHeader& header) {
  if (!header.valid) return "message without a header";
  return std::string(header.side ? "B" : "A") + " ch" + std::to_string(header.channel) + " #" +
         std::to_string(header.index) + " (" + std::to_string(header.slots) + " slots)";
}

// Scoreboard

bool ChannelScoreboard::may_lose(const SentMessage& message) const {
  return message.aborted || loss_open || message.first_time < loss_before;
}

bool ChannelScoreboard::deliver(const std::vector<uint8_t>& bytes, std::string* error) {
  for (size_t i = cursor_; i < sent.size(); i++) {
    const SentMessage& candidate = sent[i];
    if (candidate.complete && candidate.bytes == bytes) {
      lost += i - cursor_;
      cursor_ = i + 1;
      delivered++;
      return true;
    }
    bool prefix = bytes.size() < candidate.bytes.size() && !bytes.empty() &&
                  std::equal(bytes.begin(), bytes.end(), candidate.bytes.begin());
    if (prefix && truncations_allowed > 0 && may_lose(candidate)) {
      truncations_allowed--;
      lost += i - cursor_;
      cursor_ = i + 1;
      truncated++;
      return true;
    }
    if (!may_lose(candidate)) break;
  }

  errors++;
  MessageHeader got = bytes.size() >= 16 ? parse_header(bytes.data()) : MessageHeader();
  std::string want = "nothing";
  if (cursor_ < sent.size()) want = describe(parse_header(sent[cursor_].bytes.data()));
  *error = "got " + describe(got) + " with " + std::to_string(bytes.size()) + " bytes, expected " + want;

  // Resynchronize on the header so one fault is not reported for every later message
  if (got.valid)
    for (size_t i = cursor_; i < sent.size() && i < cursor_ + 4096; i++)
      if (sent[i].index == got.index) {
        cursor_ = i + 1;
        break;
      }
  return false;
}

size_t ChannelScoreboard::outstanding() const {
  size_t count = 0;
  for (size_t i = cursor_; i < sent.size(); i++)
    if (!may_lose(sent[i])) count++;
  return count;
}

// Source

void Source::setup(int side, int channel, uint64_t seed, ChannelScoreboard* board,
                   std::mt19937_64* rng) {
  side_ = side;
  channel_ = channel;
  seed_ = seed;
  board_ = board;
  rng_ = rng;
}

void Source::start_message() {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int slots;
  if (!config.slot_choices.empty()) {
    slots = config.slot_choices[(*rng_)() % config.slot_choices.size()];
  } else {
    std::uniform_int_distribution<int> size(config.min_slots, config.max_slots);
    slots = size(*rng_);
  }
  message_ = make_message(seed_, side_, channel_, next_index_, slots);

  // Valid training words as payload, one per 32 bytes after the header
  if (config.training_payload_prob > 0 && unit(*rng_) < config.training_payload_prob && slots >= 3) {
    cll_ref::TsWord ts = {};
    ts.type = cll_ref::kTsLock;
    ts.lane = uint8_t((*rng_)() % kLanes);
    ts.index = uint16_t((*rng_)());
    ts.max_lanes = kLanes;
    ts.num_vc = kChannels;
    uint8_t word[kWordBytes];
    cll_ref::ts_build(ts, word);
    for (size_t offset = 32; offset + kWordBytes <= message_.size(); offset += kWordBytes)
      std::memcpy(&message_[offset], word, kWordBytes);
    seal_message(&message_);
  }

  next_index_++;
  in_message_ = true;
  first_beat_ = true;
  placed_slots_ = 0;
  empty_last_ = unit(*rng_) < config.empty_last_prob;
  empty_pending_ = false;
}

void Source::build_beat() {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (auto& byte : data_) byte = uint8_t((*rng_)());
  keep_ = 0;
  last_ = false;

  if (empty_pending_) {
    last_ = true;
    return;
  }

  int total = int(message_.size()) / kSlotBytes;
  int remaining = total - placed_slots_;
  int count = std::min(kAxisSlots, remaining);
  std::vector<int> positions;
  if (config.null_slot_prob > 0 && unit(*rng_) < config.null_slot_prob) {
    count = 1 + int((*rng_)() % uint64_t(std::min(3, remaining)));
    std::vector<int> all = {0, 1, 2, 3};
    std::shuffle(all.begin(), all.end(), *rng_);
    positions.assign(all.begin(), all.begin() + count);
    std::sort(positions.begin(), positions.end());
  } else {
    for (int k = 0; k < count; k++) positions.push_back(k);
  }
  for (int k = 0; k < count; k++) {
    std::memcpy(&data_[size_t(positions[size_t(k)]) * kSlotBytes],
                &message_[size_t(placed_slots_ + k) * kSlotBytes], kSlotBytes);
    keep_ |= uint8_t(1u << positions[size_t(k)]);
  }
  last_ = (placed_slots_ + count == total) && !empty_last_;
}

void Source::drive(uint64_t /*now*/) {
  if (presenting_) return;
  if (force_offer) {
    force_offer = false;
    wait_cycles_ = 0;
    if (!in_message_) start_message();
    build_beat();
    presenting_ = true;
    return;
  }
  if (wait_cycles_ > 0) {
    wait_cycles_--;
    if (empty_pending_ && config.pause_null_words) {
      for (auto& byte : data_) byte = uint8_t((*rng_)());
      keep_ = 0;
      last_ = false;
      pause_word_ = true;
      presenting_ = true;
    }
    return;
  }
  if (!in_message_ && config.null_words > 0) {
    for (auto& byte : data_) byte = uint8_t((*rng_)());
    keep_ = 0;
    last_ = false;
    null_word_ = true;
    presenting_ = true;
    return;
  }
  if (!in_message_ && config.empty_messages > 0) {
    for (auto& byte : data_) byte = uint8_t((*rng_)());
    keep_ = 0;
    last_ = true;
    empty_message_ = true;
    presenting_ = true;
    return;
  }
  if (!in_message_) {
    if (!config.enabled || accepted_messages >= config.max_messages) return;
    start_message();
  }
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  if (!empty_pending_ && config.valid_prob < 1.0 && unit(*rng_) >= config.valid_prob) return;
  build_beat();
  presenting_ = true;
}

void Source::accept(uint64_t now) {
  if (!presenting_) return;
  presenting_ = false;
  accepted_beats++;
  if (pause_word_) {
    pause_word_ = false;
    return;
  }
  if (null_word_) {
    null_word_ = false;
    config.null_words--;
    return;
  }
  if (empty_message_) {
    empty_message_ = false;
    config.empty_messages--;
    empty_times.push_back(now);
    if (config.message_gap_max > 0) wait_cycles_ = int((*rng_)() % uint64_t(config.message_gap_max + 1));
    return;
  }
  if (first_beat_) {
    SentMessage sent;
    sent.bytes = message_;
    sent.index = next_index_ - 1;
    sent.first_time = now;
    board_->sent.push_back(std::move(sent));
    first_beat_ = false;
  }
  int kept = __builtin_popcount(keep_);
  placed_slots_ += kept;
  accepted_slots += uint64_t(kept);
  if (last_ && empty_pending_) empty_closes++;

  bool done = last_;
  if (!done && !empty_pending_ && placed_slots_ == int(message_.size()) / kSlotBytes && empty_last_) {
    empty_pending_ = true;
    std::uniform_int_distribution<int> pause(config.empty_last_pause_min, config.empty_last_pause_max);
    wait_cycles_ = pause(*rng_);
  } else if (config.every_other_cycle) {
    wait_cycles_ = 1;
  }
  if (done) {
    board_->sent.back().complete = true;
    accepted_messages++;
    in_message_ = false;
    if (config.message_gap_max > 0) wait_cycles_ = int((*rng_)() % uint64_t(config.message_gap_max + 1));
  }
}

void Source::abort_message() {
  if (in_message_ && !first_beat_ && !board_->sent.empty() && !board_->sent.back().complete)
    board_->sent.back().aborted = true;
  presenting_ = false;
  in_message_ = false;
  empty_message_ = false;
  null_word_ = false;
  pause_word_ = false;
  empty_pending_ = false;
  wait_cycles_ = 0;
}

// Sink

void Sink::drive() {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  ready = ready_prob >= 1.0 || unit(*rng_) < ready_prob;
}

bool Sink::sample(bool valid, const uint8_t* data, const uint8_t* keep_bytes, bool last, std::string* error,
                  bool* message_done) {
  *message_done = false;
  last_slots = 0;
  error->clear();
  const std::string where = std::string(side_ ? "B" : "A") + " m_axis ch" + std::to_string(channel_);

  // A word offered and not taken must stay, unchanged
  if (held_) {
    if (!valid)
      *error = where + ": TVALID dropped before TREADY";
    else if (std::memcmp(held_data_.data(), data, kAxisBytes) != 0 ||
             std::memcmp(held_keep_.data(), keep_bytes, kAxisBytes / 8) != 0 || held_last_ != last)
      *error = where + ": word changed while waiting for TREADY";
  }
  held_ = valid && !ready;
  if (held_) {
    std::memcpy(held_data_.data(), data, kAxisBytes);
    std::memcpy(held_keep_.data(), keep_bytes, kAxisBytes / 8);
    held_last_ = last;
  }
  if (!valid || !ready) return false;

  // TKEEP must be whole slots from slot 0
  int slots = 0;
  bool gap = false, partial = false;
  for (int k = 0; k < kAxisSlots; k++) {
    uint16_t bits = uint16_t(keep_bytes[2 * k] | (keep_bytes[2 * k + 1] << 8));
    if (bits == 0xFFFF) {
      if (gap) partial = true;
      slots++;
    } else if (bits == 0) {
      gap = true;
    } else {
      partial = true;
    }
  }
  if (partial) {
    if (error->empty()) *error = where + ": TKEEP not whole slots from slot 0";
    return true;
  }

  // A word with no kept slot may only close a message cut at a partner restart
  if (slots == 0 && (!last || message.empty() || !truncation_allowed)) {
    if (error->empty())
      *error = where + ": word with no kept slot" +
               (!last ? "" : message.empty() ? " closing no message" : " and no partner restart to cut the message");
    return true;
  }

  // Every word but the last of a message carries four slots
  if (!last && slots != kAxisSlots && error->empty())
    *error = where + ": " + std::to_string(slots) + " slots in a word without TLAST";
  words++;
  last_slots = slots;
  message.insert(message.end(), data, data + slots * kSlotBytes);
  if (message.size() > size_t(max_message_slots * kSlotBytes) && error->empty())
    *error = where + ": message longer than 256 bytes without TLAST";
  if (last) *message_done = true;
  return true;
}

void Sink::reset() {
  message.clear();
  held_ = false;
}

// APB

void ApbDriver::drive(LinkModel* model, bool in_reset) {
  model->psel_i = 0;
  model->penable_i = 0;
  model->pwrite_i = 0;
  model->pprot_i = 0;
  model->pstrb_i = 0;
  if (state_ == State::kHeld) {
    if (in_reset) {
      model->psel_i = 1;
      model->penable_i = 1;
      model->paddr_i = held_address_;
      return;
    }
    state_ = State::kIdle;
  }
  if (state_ == State::kIdle && !queue_.empty()) state_ = State::kSetup;
  else if (state_ == State::kSetup) state_ = State::kAccess;
  if (state_ == State::kIdle) return;

  ApbOp* op = queue_.front();
  model->psel_i = op->selected;
  model->penable_i = state_ == State::kAccess;
  model->pwrite_i = op->write;
  model->paddr_i = op->address;
  model->pwdata_i = op->wdata;
  model->pstrb_i = op->write || op->strobe_on_read ? op->strobe : 0;
  model->pprot_i = op->prot;
}

void ApbDriver::sample(LinkModel* model) {
  if (state_ != State::kAccess) return;
  ApbOp* op = queue_.front();
  if (op->selected && !model->pready_o) {
    op->wait_cycles++;
    return;
  }
  op->rdata = model->prdata_o;
  op->error = model->pslverr_o;
  op->done = true;
  queue_.pop_front();
  state_ = State::kIdle;
}

void ApbDriver::hold_access_in_reset(uint16_t address) {
  held_address_ = address;
  state_ = State::kHeld;
}

void ApbDriver::drop() {
  queue_.clear();
  state_ = State::kIdle;
}

// Channel

void Channel::setup(uint64_t base_delay, const int skew_words[kLanes], bool reversed,
                    std::mt19937_64* rng) {
  rng_ = rng;
  for (int lane = 0; lane < kLanes; lane++) {
    lane_map[lane] = reversed ? kLanes - 1 - lane : lane;
    delay[lane] = base_delay + uint64_t(skew_words[lane]) * kLanePeriod;
  }
}

uint64_t Channel::push(const LaneWord words[kLanes], unsigned valid_mask, uint64_t now) {
  uint64_t column = next_column_++;
  uint64_t errors_before = symbol_errors + bursts;
  bool lane_lost = false;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int lane = 0; lane < kLanes; lane++) {
    if (!((valid_mask >> lane) & 1)) continue;
    lane_lost = lane_lost || lost[lane_map[lane]];
    InFlight entry{now + delay[lane], column, words[lane]};
    if (word_hook && word_hook(lane, entry.word, now))
      for (int b = 0; b < kWordBytes; b += 3) entry.word[size_t(b)] ^= 0x5A;
    if (errors.symbol_error_rate > 0)
      for (auto& byte : entry.word)
        if (unit(*rng_) < errors.symbol_error_rate) {
          byte ^= uint8_t(1 + (*rng_)() % 255);
          symbol_errors++;
        }
    if (errors.burst_rate > 0 && unit(*rng_) < errors.burst_rate) {
      int length = 1 + int((*rng_)() % 8);
      int start = int((*rng_)() % uint64_t(kWordBytes - length + 1));
      for (int b = start; b < start + length; b++) entry.word[size_t(b)] ^= uint8_t(1 + (*rng_)() % 255);
      bursts++;
    }
    queue_[lane_map[lane]].push_back(entry);
  }
  damaged_[column % damaged_.size()] = lane_lost || symbol_errors + bursts > errors_before;
  return column;
}

void Channel::deliver(uint64_t now, LaneWord out[kLanes], unsigned* valid_mask, uint64_t column[kLanes]) {
  *valid_mask = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    auto& queue = queue_[lane];
    bool due = !queue.empty() && queue.front().arrive <= now;
    if (now < hold_until_[lane]) {
      if (emptied_[lane])
        while (!queue.empty() && queue.front().arrive <= now) queue.pop_front();
      else
        late_[lane] = late_[lane] || due;
      continue;
    }
    emptied_[lane] = false;

    bool have = false;
    while (!queue.empty() && queue.front().arrive <= now) {
      if (have) overruns++;
      out[lane] = queue.front().word;
      column[lane] = queue.front().column;
      have = true;
      queue.pop_front();
      if (late_[lane]) break;
    }
    if (late_[lane] && (queue.empty() || queue.front().arrive > now)) late_[lane] = false;
    if (have && !lost[lane]) *valid_mask |= 1u << lane;
  }
}

void Channel::hold(int lane, uint64_t until) {
  hold_until_[lane] = until;
  emptied_[lane] = false;
}

void Channel::phy_reset(int lane, uint64_t now) {
  bool held = now < hold_until_[lane];
  if (!held && !late_[lane]) return;
  auto& queue = queue_[lane];
  while (!queue.empty() && queue.front().arrive <= now) queue.pop_front();
  late_[lane] = false;
  emptied_[lane] = held;
}

bool Channel::corrupt_columns(uint64_t first, uint64_t last) {
  bool any = false;
  for (auto& queue : queue_)
    for (auto& entry : queue)
      if (entry.column >= first && entry.column <= last) {
        // Bytes 0, 3, 6 and so on hit each codeword about three times a word,
        // far beyond the two symbols a codeword can correct.
        for (int b = 0; b < kWordBytes; b += 3) entry.word[size_t(b)] ^= uint8_t(1 + (*rng_)() % 255);
        any = true;
      }
  if (any) corrupted_flits++;
  for (uint64_t column = first; column <= last; column++) damaged_[column % damaged_.size()] = true;
  return any;
}

bool Channel::replace_word(uint64_t first, uint64_t last, const LaneWord& from, const LaneWord& to) {
  for (auto& queue : queue_)
    for (auto& entry : queue)
      if (entry.column >= first && entry.column <= last && entry.word == from) {
        entry.word = to;
        return true;
      }
  return false;
}

void Channel::mark_damaged(uint64_t first, uint64_t last) {
  for (uint64_t column = first; column <= last; column++) damaged_[column % damaged_.size()] = true;
}

bool Channel::damaged(uint64_t first, uint64_t last) const {
  for (uint64_t column = first; column <= last; column++)
    if (damaged_[column % damaged_.size()]) return true;
  return false;
}

void Channel::clear() {
  for (auto& queue : queue_) queue.clear();
}

// PHY lane: acknowledge a reset request after a delay, lock after the
// acknowledge drops. The request is ignored while the lane logic is in reset.

void PhyLane::step(bool req, bool lane_lost, bool lane_in_reset, bool core_in_reset, bool withdraw_allowed) {
  if (lane_in_reset) {
    req_seen = false;
    ack = false;
    drop_left = 0;
    if (!lock) count = 0;
    return;
  }

  // A request seen again before the acknowledge dropped is the same request
  if (req) {
    drop_left = 0;
    if (!req_seen) {
      req_seen = true;
      if (!ack) {
        resets++;
        count = 0;
        if (rng) ack_delay = 1 + ack_min + int((*rng)() % uint64_t(ack_max - ack_min + 1));
      }
    }
    lock = false;
    if (!ack && !ack_withheld && ++count >= ack_delay) ack = true;
    return;
  }

  if (req_seen && !ack && !withdraw_allowed) violations++;  // request withdrawn before its acknowledge
  if (req_seen) {
    req_seen = false;
    count = 0;
    if (rng && ack)
      drop_left = drop_min + int((*rng)() % uint64_t(drop_max - drop_min + 1));
    else
      ack = false;
  }
  if (ack) {
    if (core_in_reset || --drop_left > 0) return;
    ack = false;
    drop_left = 0;
  }
  if (lane_lost) {
    lock = false;
    count = 0;
    return;
  }
  if (!lock && ++count >= lock_delay) lock = true;
}

}  // namespace tb
