// Packing and replay protocol models

#include <algorithm>
#include <cstring>

#include "cll_ref.h"

namespace cll_ref {

// Packer

Packer::Packer(int num_vc) : queues_(size_t(num_vc)) {}

void Packer::push(int vc, const std::vector<uint8_t>& message) {
  int slots = int((message.size() + kSlotBytes - 1) / kSlotBytes);
  for (int k = 0; k < slots; k++) {
    Slot slot = {};
    for (int b = 0; b < kSlotBytes; b++) {
      size_t index = size_t(k * kSlotBytes + b);
      slot.bytes[b] = index < message.size() ? message[index] : 0;
    }
    slot.last = k == slots - 1;
    queues_[size_t(vc)].push_back(slot);
  }
}

int Packer::pending_slots(int vc) const { return int(queues_[size_t(vc)].size()); }

bool Packer::next_flit(int vc, PackedFlit* flit, int max_slots) {
  auto& queue = queues_[size_t(vc)];
  if (queue.empty()) return false;
  *flit = PackedFlit();
  flit->vc = uint8_t(vc);
  int count = std::min<int>({max_slots, kSlots, int(queue.size())});
  for (int k = 0; k < count; k++) {
    std::memcpy(flit->payload + k * kSlotBytes, queue.front().bytes, kSlotBytes);
    if (queue.front().last) flit->slot_last |= uint16_t(1u << k);
    queue.pop_front();
  }
  flit->slot_count = uint8_t(count);
  return true;
}

bool Packer::next_flit_rr(PackedFlit* flit) {
  int num_vc = int(queues_.size());
  for (int step = 0; step < num_vc; step++) {
    int vc = (next_vc_ + step) % num_vc;
    if (!queues_[size_t(vc)].empty()) {
      next_vc_ = (vc + 1) % num_vc;
      return next_flit(vc, flit);
    }
  }
  return false;
}

// Pack checker

PackChecker::PackChecker(int num_vc)
    : num_vc_(num_vc), expected_(size_t(num_vc)), partial_(size_t(num_vc)) {}

void PackChecker::expect(int vc, const std::vector<uint8_t>& message) {
  std::vector<uint8_t> padded = message;
  padded.resize((message.size() + kSlotBytes - 1) / kSlotBytes * kSlotBytes, 0);
  expected_[size_t(vc)].push_back(padded);
}

bool PackChecker::accept(const uint8_t flit[256], std::string* error) {
  Lcw lcw = lcw_get(flit);
  int used = lcw.is_data ? lcw.slot_count : 0;
  if (!lcw.is_data && (lcw.slot_count || lcw.slot_vc || lcw.slot_last)) {
    *error = "idle flit with a slot map";
    return false;
  }
  if (lcw.is_data && (lcw.slot_count < 1 || lcw.slot_count > kSlots)) {
    *error = "data flit slot_count " + std::to_string(lcw.slot_count);
    return false;
  }
  if (lcw.is_data && lcw.slot_vc >= num_vc_) {
    *error = "slot_vc " + std::to_string(lcw.slot_vc) + " beyond NUM_VC";
    return false;
  }
  if (lcw.slot_last >> used) {
    *error = "slot_last bit set on an unused slot";
    return false;
  }
  for (int i = used * kSlotBytes; i < kPayloadBytes; i++)
    if (flit[i]) {
      *error = "unused slot byte " + std::to_string(i) + " not zero";
      return false;
    }
  if (!lcw.is_data) return true;

  data_flits_++;
  slots_ += uint64_t(used);
  auto& partial = partial_[lcw.slot_vc];
  auto& expected = expected_[lcw.slot_vc];
  for (int k = 0; k < used; k++) {
    partial.insert(partial.end(), flit + k * kSlotBytes, flit + (k + 1) * kSlotBytes);
    if (!((lcw.slot_last >> k) & 1)) continue;
    if (expected.empty()) {
      *error = "channel " + std::to_string(lcw.slot_vc) + ": message not expected";
      return false;
    }
    if (partial != expected.front()) {
      *error = "channel " + std::to_string(lcw.slot_vc) + ": message " + std::to_string(matched_) +
               " differs (" + std::to_string(partial.size()) + " bytes, expected " +
               std::to_string(expected.front().size()) + ")";
      return false;
    }
    expected.pop_front();
    partial.clear();
    matched_++;
  }
  return true;
}

int PackChecker::messages_outstanding() const {
  int count = 0;
  for (const auto& queue : expected_) count += int(queue.size());
  return count;
}

double PackChecker::fill_percent() const {
  return data_flits_ ? 100.0 * double(slots_) / double(kSlots * data_flits_) : 0.0;
}

// Sender

Sender::Sender(int replay_depth, uint64_t replay_timeout, int replay_limit)
    : depth_(std::min(replay_depth, kSeqHalf - 1)), timeout_(replay_timeout), limit_(replay_limit) {}

bool Sender::window_full() const { return outstanding() >= depth_; }

// A resend asked for while the go-back-N of a resume is under way joins it
// and is not counted either
void Sender::queue_resend(uint16_t from, uint16_t to_exclusive) {
  bool in_pass = !resume_pass_.empty();
  for (uint16_t seq = from; seq != to_exclusive; seq = seq_add(seq, 1)) {
    if (std::find(resend_.begin(), resend_.end(), seq) == resend_.end()) resend_.push_back(seq);
    if (in_pass) resume_pass_.insert(seq);
  }
}

TxFlit Sender::next(bool have_new, uint64_t new_id, uint64_t now) {
  if (outstanding() > 0 && now - timer_start_ >= timeout_) {
    timeouts_++;
    timer_start_ = now;
    queue_resend(oldest_, seq_add(oldest_, 1));
  }

  while (!resend_.empty()) {
    uint16_t seq = resend_.front();
    resend_.pop_front();
    bool counted = resume_pass_.erase(seq) == 0;
    if (seq_diff(seq, oldest_) >= outstanding()) continue;  // acked meanwhile
    if (seq == oldest_) {
      timer_start_ = now;
      if (counted && ++oldest_replays_ > limit_) retrain_ = true;
    }
    return {true, true, seq, stored_[seq]};
  }

  if (have_new && !window_full()) {
    if (outstanding() == 0) timer_start_ = now;
    uint16_t seq = next_;
    stored_[seq] = new_id;
    next_ = seq_add(next_, 1);
    return {true, false, seq, new_id};
  }
  return {false, false, next_, 0};
}

bool Sender::feedback(uint16_t ack, uint16_t nak_seq, bool nak_gbn, uint64_t now) {
  bool legal = true;
  uint16_t last_acked = seq_add(oldest_, -1);
  int advance = seq_diff(ack, last_acked);
  if (advance > outstanding() && advance < kSeqHalf) legal = false;
  if (advance > 0 && advance <= outstanding()) {
    for (int i = 0; i < advance; i++) {
      stored_.erase(seq_add(oldest_, i));
      resume_pass_.erase(seq_add(oldest_, i));
    }
    oldest_ = seq_add(ack, 1);
    timer_start_ = now;
    oldest_replays_ = 0;
    retrain_ = false;
  }

  bool has_nak = nak_gbn || nak_seq != ack;
  if (!has_nak) return legal;

  // A selective NAK for a number not yet sent comes from a failed flit and is
  // ignored. A go-back-N NAK may name the next number and no further.
  int ahead = seq_diff(nak_seq, oldest_);
  if (ahead >= outstanding()) {
    if (nak_gbn && ahead > outstanding() && ahead < kSeqHalf) legal = false;
    return legal;
  }
  if (nak_gbn) {
    resume_pass_.clear();
    queue_resend(nak_seq, next_);
  }
  else
    queue_resend(nak_seq, seq_add(nak_seq, 1));
  return legal;
}

bool Sender::resume(uint16_t resume_seq, uint64_t now) {
  resend_.clear();
  int advance = seq_diff(resume_seq, oldest_);
  bool valid = advance <= outstanding();
  if (valid) {
    for (int i = 0; i < advance; i++) stored_.erase(seq_add(oldest_, i));
    oldest_ = resume_seq;
  }
  // Nothing counts toward the limit until the go-back-N of the resume is sent
  resume_pass_.clear();
  queue_resend(oldest_, next_);
  for (uint16_t seq = oldest_; seq != next_; seq = seq_add(seq, 1)) resume_pass_.insert(seq);
  timer_start_ = now;
  oldest_replays_ = 0;
  retrain_ = false;
  return valid;
}

void Sender::restart() {
  next_ = 0;
  oldest_ = 0;
  stored_.clear();
  resend_.clear();
  resume_pass_.clear();
  oldest_replays_ = 0;
  retrain_ = false;
}

// Receiver

Receiver::Receiver(int reorder_depth, uint64_t renak_interval)
    : depth_(reorder_depth), renak_(renak_interval) {}

void Receiver::nak_missing_below(uint16_t seq, uint64_t now) {
  for (uint16_t n = expected_; n != seq && seq_diff(n, expected_) < depth_; n = seq_add(n, 1)) {
    if (stored_.count(n) || naked_.count(n)) continue;
    naked_[n] = now;
    naks_.push_back({n, false});
  }
}

void Receiver::accept(bool is_data, uint16_t seq, uint64_t now, std::vector<uint16_t>* released,
                      std::vector<Nak>* queued) {
  size_t before = naks_.size();
  classify(is_data, seq, now, released);
  if (queued) queued->insert(queued->end(), naks_.begin() + long(before), naks_.end());
}

void Receiver::classify(bool is_data, uint16_t seq, uint64_t now, std::vector<uint16_t>* released) {
  int ahead = seq_diff(seq, expected_);
  raise_sent_bound(is_data ? seq_add(seq, 1) : seq);
  if (!is_data) {
    pull_back_front();
    if (ahead > 0 && ahead < kSeqHalf) nak_missing_below(seq, now);
    return;
  }

  if (ahead == 0) {
    stored_[seq] = true;
    while (stored_.count(expected_)) {
      stored_.erase(expected_);
      naked_.erase(expected_);
      if (released) released->push_back(expected_);
      expected_ = seq_add(expected_, 1);
    }
    gbn_pending_ = false;
  } else if (ahead < depth_) {
    if (stored_.count(seq)) {
      duplicates_++;
    } else {
      stored_[seq] = true;
      naked_.erase(seq);
    }
    nak_missing_below(seq, now);
  } else if (ahead < kSeqHalf) {
    overflows_++;
    if (!gbn_pending_) {
      gbn_pending_ = true;
      naks_.push_back({expected_, true});
    }
  } else {
    duplicates_++;
  }
}

uint16_t Receiver::nak_front() const {
  uint16_t front = expected_;
  while (seq_diff(front, expected_) < depth_ && (stored_.count(front) || naked_.count(front)))
    front = seq_add(front, 1);
  return front;
}

void Receiver::failed(uint64_t now, std::vector<Nak>* queued) {
  uint16_t front = nak_front();
  if (seq_diff(front, expected_) >= depth_) return;
  naked_[front] = now;
  naks_.push_back({front, false});
  if (queued) queued->push_back({front, false});
}

// S only moves forward, and stays 0 to 511 ahead of E
void Receiver::raise_sent_bound(uint16_t bound) {
  if (seq_diff(sent_bound_, expected_) >= kSeqHalf) sent_bound_ = expected_;
  int ahead = seq_diff(bound, expected_);
  if (ahead < kSeqHalf && ahead > seq_diff(sent_bound_, expected_)) sent_bound_ = bound;
}

// No number from S on had been sent, so NAKs of failed flits there are dropped
void Receiver::pull_back_front() {
  if (seq_diff(sent_bound_, expected_) >= kSeqHalf) sent_bound_ = expected_;
  uint16_t front = nak_front();
  int beyond = seq_diff(front, sent_bound_);
  if (beyond == 0 || beyond >= kSeqHalf) return;
  for (uint16_t seq = sent_bound_; seq != front; seq = seq_add(seq, 1)) naked_.erase(seq);
}

void Receiver::resume() { pull_back_front(); }

bool Receiver::pop_nak(uint64_t now, Nak* nak) {
  // Still missing one interval after it was last queued: queue it again
  for (auto& entry : naked_)
    if (now - entry.second >= renak_ && !stored_.count(entry.first)) {
      entry.second = now;
      naks_.push_back({entry.first, false});
    }

  while (!naks_.empty()) {
    Nak front = naks_.front();
    naks_.pop_front();
    if (front.gbn) {
      if (front.seq != expected_) continue;
      gbn_pending_ = false;
      *nak = front;
      return true;
    }
    if (seq_diff(front.seq, expected_) >= kSeqHalf || stored_.count(front.seq) || !naked_.count(front.seq))
      continue;
    *nak = front;
    return true;
  }
  return false;
}

void Receiver::restart() {
  expected_ = 0;
  sent_bound_ = 0;
  stored_.clear();
  naked_.clear();
  naks_.clear();
  gbn_pending_ = false;
}

// Wire checker

WireChecker::WireChecker(int replay_depth) : depth_(replay_depth) {}

bool WireChecker::on_flit(const uint8_t flit[256], std::string* error) {
  if (!crc64_check(flit)) {
    *error = "CRC-64 bytes wrong";
    return false;
  }
  uint8_t copy[256];
  std::memcpy(copy, flit, sizeof(copy));
  rs_encode(copy);
  if (std::memcmp(copy + kParityByte, flit + kParityByte, 16) != 0) {
    *error = "RS parity bytes wrong";
    return false;
  }

  Lcw lcw = lcw_get(flit);
  if (ack_seen_ && seq_diff(lcw.ack, last_ack_) >= kSeqHalf) {
    *error = "ack moved back from " + std::to_string(last_ack_) + " to " + std::to_string(lcw.ack);
    return false;
  }
  ack_seen_ = true;
  last_ack_ = lcw.ack;

  if (!lcw.is_data) {
    if (lcw.seq != next_) {
      *error = "idle seq " + std::to_string(lcw.seq) + ", next is " + std::to_string(next_);
      return false;
    }
    idle_++;
    return true;
  }

  std::vector<uint8_t> body(flit, flit + kPayloadBytes);
  body.push_back(lcw.slot_vc);
  body.push_back(lcw.slot_count);
  body.push_back(uint8_t(lcw.slot_last));
  body.push_back(uint8_t(lcw.slot_last >> 8));

  if (lcw.seq == next_) {
    sent_[lcw.seq] = body;
    sent_.erase(seq_add(lcw.seq, -depth_));
    next_ = seq_add(next_, 1);
    new_++;
    return true;
  }
  int behind = seq_diff(next_, lcw.seq);
  if (behind > depth_) {
    *error = "data seq " + std::to_string(lcw.seq) + " neither new (" + std::to_string(next_) +
             ") nor in the replay window";
    return false;
  }
  auto stored = sent_.find(lcw.seq);
  if (stored == sent_.end() || stored->second != body) {
    *error = "resent seq " + std::to_string(lcw.seq) + " differs from its first copy";
    return false;
  }
  resent_++;
  return true;
}

bool WireChecker::on_partner_ack(uint16_t ack, std::string* error) {
  if (seq_diff(seq_add(next_, -1), ack) >= kSeqHalf) {
    *error = "partner ack " + std::to_string(ack) + " ahead of the last seq sent";
    return false;
  }
  if (partner_ack_seen_ && seq_diff(ack, partner_ack_) >= kSeqHalf) {
    *error = "partner ack moved back";
    return false;
  }
  partner_ack_seen_ = true;
  partner_ack_ = ack;
  return true;
}

bool WireChecker::on_partner_nak(uint16_t ack, uint16_t nak_seq, bool nak_gbn, int reorder_depth,
                                 uint64_t failed_since_idle, std::string* error) {
  std::string nak = std::string(nak_gbn ? "go-back-N" : "selective") + " NAK " + std::to_string(nak_seq);
  if (nak_seq == ack) {
    if (nak_gbn) *error = "nak_gbn set without a NAK";
    return !nak_gbn;
  }

  // The receiver NAKs from E, below R + REORDER_DEPTH, and its ack is R - 1
  int above_ack = seq_diff(nak_seq, ack);
  if (above_ack > reorder_depth + (nak_gbn ? 1 : 0)) {
    *error = nak + " is " + std::to_string(above_ack) + " ahead of ack " + std::to_string(ack);
    return false;
  }

  // Numbers this side has not sent yet
  int unsent = seq_diff(nak_seq, next_);
  if (unsent >= kSeqHalf) return true;
  if (nak_gbn && unsent > 0) {
    *error = nak + " beyond the next number " + std::to_string(next_);
    return false;
  }
  if (!nak_gbn && uint64_t(unsent) >= failed_since_idle) {
    *error = nak + " names a number not yet sent (next " + std::to_string(next_) + ") with " +
             std::to_string(failed_since_idle) + " failed flits since the last good idle";
    return false;
  }
  return true;
}

void WireChecker::restart() {
  next_ = 0;
  ack_seen_ = false;
  partner_ack_seen_ = false;
  sent_.clear();
}

}  // namespace cll_ref
