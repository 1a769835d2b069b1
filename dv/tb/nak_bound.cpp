// NAKs of each missing number on a receiver's wire against the re-NAK bounds

#include "nak_bound.h"

#include <algorithm>
#include <cstdio>

namespace tb {

uint64_t three_flit_cycles(int width) {
  uint64_t flit_ps = uint64_t(cll_ref::kSegments / std::max(width, 1)) * kLanePeriod;
  return (3 * flit_ps + kCorePeriod - 1) / kCorePeriod;
}

uint64_t renak_cycles(uint64_t renak_interval, int width) { return renak_interval + three_flit_cycles(width); }

NakBound::NakBound(LinkPair& pair, int receiver, uint64_t renak_interval)
    : pair_(pair), receiver_(receiver), interval_(renak_interval) {
  for (int side = 0; side < kSides; side++) trainings_[side] = pair.monitor[side].trainings;
}

// A record runs from the first NAK of a number until the receiver's ack covers
// it. A resume, and a good idle flit that shows the number was not yet sent,
// clear its NAK state and end the record early. A NAK of a number that was not
// yet sent can come from a failed flit, so the first copy of a number reaching
// the receiver ends its record as well. Ending a record early only splits its
// NAKs over two records, which can hide an excess but never make one.
void NakBound::observe(const FlitInfo& info, bool corrupted, uint64_t received) {
  bool trained = false;
  for (int side = 0; side < kSides; side++)
    if (pair_.monitor[side].trainings != trainings_[side]) {
      trainings_[side] = pair_.monitor[side].trainings;
      trained = true;
    }
  if (trained) {
    close_all();
    arrivals_.clear();
  }

  // Good idle flits and first copies from the sender, once they reach the receiver
  while (!arrivals_.empty() && arrivals_.front().time <= info.first_time) {
    Arrival arrival = arrivals_.front();
    arrivals_.pop_front();
    if (arrival.is_data) {
      close(arrival.seq);
      continue;
    }
    std::vector<uint16_t> unsent;
    for (const auto& entry : open_)
      if (cll_ref::seq_diff(entry.first, arrival.seq) < cll_ref::kSeqHalf) unsent.push_back(entry.first);
    for (uint16_t seq : unsent) close(seq);
  }

  if (info.side != receiver_) {
    if (info.is_new || (!info.lcw.is_data && !corrupted))
      arrivals_.push_back({received, info.lcw.seq, info.lcw.is_data});
    return;
  }

  // Numbers the ack covers
  const cll_ref::Lcw& lcw = info.lcw;
  std::vector<uint16_t> covered;
  for (const auto& entry : open_)
    if (cll_ref::seq_diff(lcw.ack, entry.first) < cll_ref::kSeqHalf) covered.push_back(entry.first);
  for (uint16_t seq : covered) close(seq);

  if (lcw.nak_seq == lcw.ack) return;
  auto found = open_.find(lcw.nak_seq);
  if (found == open_.end()) {
    Record record;
    record.seq = lcw.nak_seq;
    record.first = info.time;
    record.width = pair_.monitor[receiver_].width();
    found = open_.emplace(lcw.nak_seq, record).first;
  }
  Record& record = found->second;
  if (lcw.nak_gbn) {
    if (record.gbn == 0) {
      record.first_gbn = info.time;
      gbn_first++;
    }
    record.gbn++;
    record.last_gbn = info.time;
    gbn_sent++;
  } else {
    record.selective++;
    record.last_selective = info.time;
    selective_sent++;
  }
}

// Selective NAKs: the first, its copy, one renewal by a resend, and re-NAKs at
// least I apart, the first of them at least I after the NAK before it. Go-back-N
// NAKs naming the same E: the record of the last one lapses no sooner than I
// after it was sent, and never with re-NAK off.
void NakBound::judge(Record* record) const {
  const uint64_t interval_ps = interval_ ? renak_cycles(interval_, record->width) * kCorePeriod : 0;
  const uint64_t slack_ps = kSlackCycles * kCorePeriod;
  record->selective_bound = 3;
  record->gbn_bound = 1;
  if (interval_ps) {
    if (record->selective)
      record->selective_bound += int((record->last_selective - record->first + slack_ps) / interval_ps);
    if (record->gbn) record->gbn_bound += int((record->last_gbn - record->first_gbn + slack_ps) / interval_ps);
  }
  record->ok = record->selective <= record->selective_bound && record->gbn <= record->gbn_bound;
}

std::string NakBound::describe(const Record& record) const {
  char text[240];
  double span = record.selective ? double(record.last_selective - record.first) / 1000.0 : 0.0;
  double gbn_span = record.gbn ? double(record.last_gbn - record.first_gbn) / 1000.0 : 0.0;
  std::snprintf(text, sizeof(text),
                "number %u: %d selective NAKs over %.1f ns (bound %d), %d go-back-N NAKs over %.1f ns (bound %d), "
                "renak_interval %llu, x%d",
                record.seq, record.selective, span, record.selective_bound, record.gbn, gbn_span, record.gbn_bound,
                (unsigned long long)interval_, record.width);
  return text;
}

void NakBound::close(uint16_t seq) {
  auto found = open_.find(seq);
  if (found == open_.end()) return;
  Record record = found->second;
  open_.erase(found);
  judge(&record);
  selective_max = std::max(selective_max, record.selective);
  gbn_max = std::max(gbn_max, record.gbn);
  if (!record.ok) {
    violations++;
    if (violation_text.size() < 5) violation_text.push_back(describe(record));
  }
  closed.push_back(record);
}

void NakBound::close_all() {
  while (!open_.empty()) close(open_.begin()->first);
}

void NakBound::finish() { close_all(); }

const NakBound::Record* NakBound::find(uint16_t seq) const {
  auto found = open_.find(seq);
  if (found != open_.end()) return &found->second;
  for (auto record = closed.rbegin(); record != closed.rend(); ++record)
    if (record->seq == seq) return &*record;
  return nullptr;
}

}  // namespace tb
