// Recovery loop timing at the PHY ports, and the channel delay for a 400 ns round trip

#include "loop_probe.h"

#include <algorithm>
#include <cstdio>

namespace tb {

using cll_ref::kSeqHalf;
using cll_ref::seq_add;
using cll_ref::seq_diff;

void Spread::add(double value) {
  min = count ? std::min(min, value) : value;
  max = count ? std::max(max, value) : value;
  sum += value;
  count++;
}

std::string Spread::text() const {
  if (!count) return "no samples";
  double mean = sum / double(count);
  char text[240];
  std::snprintf(text, sizeof(text),
                "min %.1f mean %.1f max %.1f ns, %.1f %.1f %.1f core cycles, %.1f %.1f %.1f flit times, "
                "%llu samples",
                min / 1000, mean / 1000, max / 1000, min / kCorePeriod, mean / kCorePeriod, max / kCorePeriod,
                min / 8000, mean / 8000, max / 8000, (unsigned long long)count);
  return text;
}

// Probe

LoopProbe::LoopProbe(LinkPair& pair) : pair_(pair), ends_{End(kReorderDepth[0]), End(kReorderDepth[1])} {
  pair_.flit_observer = [this](const FlitInfo& info, bool corrupted, uint64_t received) {
    on_flit(info, corrupted, received);
  };
}

void LoopProbe::on_flit(const FlitInfo& info, bool corrupted, uint64_t received) {
  transmit(info.side, info, corrupted);
  ends_[1 - info.side].arrivals.push_back({received, !corrupted, info.lcw});
}

void LoopProbe::clear_figures() {
  for (int side = 0; side < kSides; side++) {
    turnaround[side] = ack_turnaround[side] = nak_turnaround[side] = Spread();
    replay_turnaround[side] = loop[side] = Spread();
    unexplained_naks[side] = 0;
  }
}

void LoopProbe::finish() {
  for (int side = 0; side < kSides; side++) receive_until(side, UINT64_MAX);
}

void LoopProbe::receive_until(int side, uint64_t time) {
  auto& arrivals = ends_[side].arrivals;
  while (!arrivals.empty() && arrivals.front().time < time) {
    Arrival arrival = arrivals.front();
    arrivals.pop_front();
    receive(side, arrival);
  }
}

// A partner flit reaches this side's receive port

void LoopProbe::receive(int side, const Arrival& arrival) {
  End& end = ends_[side];
  const cll_ref::Lcw& lcw = arrival.lcw;
  std::vector<cll_ref::Nak> queued;
  if (!arrival.good) {
    end.receiver.failed(arrival.time, &queued);
    for (const cll_ref::Nak& nak : queued)
      if (!end.naked.count(nak.seq)) end.nak_causes.emplace(nak.seq, arrival.time);
    return;
  }

  // Receive side: what this flit released and which NAKs it queued
  std::vector<uint16_t> released;
  end.receiver.accept(lcw.is_data, lcw.seq, arrival.time, &released, &queued);
  if (!released.empty()) end.ack_causes.push_back({released.front(), arrival.time});
  for (uint16_t seq : released) {
    end.nak_causes.erase(seq);
    end.naked.erase(seq);
  }
  for (const cll_ref::Nak& nak : queued)
    if (!end.naked.count(nak.seq)) end.nak_causes.emplace(nak.seq, arrival.time);

  // Transmit side: the ack frees lost flits, and a NAK asks for a replay
  uint16_t last_acked = seq_add(end.oldest, -1);
  int outstanding = seq_diff(end.next_seq, end.oldest);
  int advance = seq_diff(lcw.ack, last_acked);
  if (advance > 0 && advance <= outstanding) {
    for (int i = 0; i < advance; i++) {
      uint16_t seq = seq_add(end.oldest, i);
      auto lost = end.lost.find(seq);
      if (lost != end.lost.end()) {
        loop[side].add(double(arrival.time - lost->second));
        end.lost.erase(lost);
      }
      end.replay_wanted.erase(seq);
    }
    end.oldest = seq_add(lcw.ack, 1);
  }
  // The sender ignores a NAK for a number it had not sent when the NAK arrived
  bool has_nak = lcw.nak_seq != lcw.ack;
  int window = seq_diff(end.next_seq, end.oldest);
  if (has_nak && seq_diff(lcw.nak_seq, end.oldest) < window && first_sent_[side][lcw.nak_seq] < arrival.time)
    end.replay_wanted.emplace(lcw.nak_seq, arrival.time);
}

// A flit of this side at its transmit port

void LoopProbe::transmit(int side, const FlitInfo& info, bool corrupted) {
  receive_until(side, info.first_time);
  End& end = ends_[side];
  const cll_ref::Lcw& lcw = info.lcw;
  cll_ref::Nak drained;
  while (end.receiver.pop_nak(info.first_time, &drained)) {
  }

  // Receive side: the first ack that covers each releasing flit
  if (!end.ack_seen || (lcw.ack != end.ack && seq_diff(lcw.ack, end.ack) < kSeqHalf)) {
    while (!end.ack_causes.empty() && seq_diff(lcw.ack, end.ack_causes.front().first) < kSeqHalf) {
      double time = double(info.first_time - end.ack_causes.front().second);
      ack_turnaround[side].add(time);
      turnaround[side].add(time);
      end.ack_causes.pop_front();
    }
    end.ack_seen = true;
    end.ack = lcw.ack;
  }

  // The first NAK for each number, measured from the flit that called for it
  if (lcw.nak_seq != lcw.ack) {
    auto cause = end.nak_causes.find(lcw.nak_seq);
    if (cause != end.nak_causes.end()) {
      double time = double(info.first_time - cause->second);
      nak_turnaround[side].add(time);
      turnaround[side].add(time);
      end.nak_causes.erase(cause);
    } else if (!end.naked.count(lcw.nak_seq)) {
      unexplained_naks[side]++;
    }
    end.naked.insert(lcw.nak_seq);
  }

  // Transmit side: first copies lost on the way, and replays asked for
  if (info.is_new) {
    end.next_seq = seq_add(lcw.seq, 1);
    first_sent_[side][lcw.seq] = info.first_time;
    end.lost.erase(lcw.seq);
    if (corrupted) end.lost.emplace(lcw.seq, info.first_time);
  }
  if (info.is_replay) {
    auto wanted = end.replay_wanted.find(lcw.seq);
    if (wanted != end.replay_wanted.end()) {
      replay_turnaround[side].add(double(info.first_time - wanted->second));
      end.replay_wanted.erase(wanted);
    }
  }
}

void LoopProbe::report(Checks& checks, const std::string& prefix, bool measured) {
  auto line = [&](const std::string& what, const Spread& spread) {
    std::string text = prefix + " " + what + ": " + spread.text();
    if (measured) {
      std::printf("MEASURED %s\n", text.c_str());
      std::fflush(stdout);
    } else {
      checks.note(text);
    }
  };
  for (int side = 0; side < kSides; side++) {
    std::string name = side ? "B" : "A";
    line("turnaround at " + name + ", ack or NAK", turnaround[side]);
    line("turnaround at " + name + ", acks", ack_turnaround[side]);
    line("turnaround at " + name + ", first NAKs", nak_turnaround[side]);
    checks.note(std::to_string(unexplained_naks[side]) + " NAKs from " + name + " without a modeled cause");
  }
  if (!measured) return;
  for (int side = 0; side < kSides; side++)
    line(std::string("replay turnaround at ") + (side ? "B" : "A"), replay_turnaround[side]);
  for (int side = 0; side < kSides; side++)
    line(std::string("loss to freeing ack, ") + (side ? "B->A" : "A->B") + " flits", loop[side]);
}

// Round trip calibration

RoundTripSetting calibrate_round_trip(Checks& checks, const uint64_t start_ps[kSides],
                                      const RoundTripMeasure& measure) {
  // Aim inside the allowed 400 to 408 ns, near the bottom because a longer run
  // can only lower the least round trip
  constexpr double kTarget = 402000, kLow = 401000, kHigh = 406000;
  constexpr int kMaxRuns = 6;
  RoundTripSetting setting;
  uint64_t delay[kSides] = {start_ps[0], start_ps[1]};
  double round_trip = 0;
  while (setting.runs < kMaxRuns) {
    bool ok = measure(delay, &round_trip);
    setting.runs++;
    char text[160];
    std::snprintf(text, sizeof(text), "calibration: delay A->B %.3f ns, B->A %.3f ns, %s %.3f ns",
                  double(delay[0]) / 1000, double(delay[1]) / 1000, ok ? "least round trip" : "no link or no ack,",
                  ok ? round_trip / 1000 : 0.0);
    checks.note(text);
    if (!ok) break;
    if (round_trip >= kLow && round_trip <= kHigh) {
      setting.found = true;
      break;
    }

    // The first step shares the error between both directions. A change of the
    // A->B delay moves B's ack across its own flit boundaries in 8 ns steps,
    // while the B->A delay adds to the round trip one for one, so later steps
    // trim that one alone.
    double error = kTarget - round_trip;
    bool first = setting.runs == 1;
    for (int side = first ? 0 : 1; side < kSides; side++) {
      double moved = double(delay[side]) + (first ? error / 2 : error);
      delay[side] = uint64_t(std::max(moved, double(kLanePeriod)));
    }
  }
  for (int side = 0; side < kSides; side++) setting.delay_ps[side] = delay[side];
  setting.round_trip_ns = round_trip / 1000;
  return setting;
}

}  // namespace tb
