// Recovery loop timing at the PHY ports, and the channel delay for a 400 ns round trip

#pragma once

#include <deque>
#include <map>
#include <set>
#include <string>

#include "link_pair.h"

namespace tb {

// Minimum, mean and maximum of one timing, in ps
struct Spread {
  uint64_t count = 0;
  double sum = 0, min = 0, max = 0;
  void add(double value);
  std::string text() const;  // ns, core cycles and flit times
};

// Follows both directions from the flits at the transmit ports and the time each
// reaches the partner's receive port. A receiver model on each side says which
// arriving flit caused an ack or a NAK.
class LoopProbe {
 public:
  explicit LoopProbe(LinkPair& pair);
  void clear_figures();
  void finish();  // takes in the flits still on their way
  void report(Checks& checks, const std::string& prefix, bool measured);

  Spread turnaround[kSides];  // by the side that turns the ack or NAK around
  Spread ack_turnaround[kSides], nak_turnaround[kSides];
  Spread replay_turnaround[kSides];  // by the side that resends
  Spread loop[kSides];               // by the side whose flit was lost
  uint64_t unexplained_naks[kSides] = {};

 private:
  struct Arrival {
    uint64_t time;
    bool good;
    cll_ref::Lcw lcw;
  };
  struct End {
    explicit End(int reorder_depth) : receiver(reorder_depth, UINT64_MAX / 4) {}

    // Receive side, for the partner's flits
    std::deque<Arrival> arrivals;
    cll_ref::Receiver receiver;
    std::deque<std::pair<uint16_t, uint64_t>> ack_causes;  // lowest number a flit released, its arrival
    std::map<uint16_t, uint64_t> nak_causes;
    std::set<uint16_t> naked;  // NAKed on the wire and not yet released
    bool ack_seen = false;
    uint16_t ack = 0;

    // Transmit side, for this side's own flits
    uint16_t next_seq = 0, oldest = 0;
    std::map<uint16_t, uint64_t> replay_wanted;  // NAKed number, arrival of the NAK
    std::map<uint16_t, uint64_t> lost;           // first copy lost, its first word
  };

  void on_flit(const FlitInfo& info, bool corrupted, uint64_t received);
  void receive_until(int side, uint64_t time);
  void receive(int side, const Arrival& arrival);
  void transmit(int side, const FlitInfo& info, bool corrupted);

  LinkPair& pair_;
  End ends_[kSides];
  uint64_t first_sent_[kSides][cll_ref::kSeqSpace] = {};  // first word of a number's first copy
};

// Channel delays each way that put the least round trip at A between 400 and
// 408 ns. measure runs the link at the given delays and returns its least round
// trip in ps.
struct RoundTripSetting {
  bool found = false;
  uint64_t delay_ps[kSides] = {};
  double round_trip_ns = 0;
  int runs = 0;
};
using RoundTripMeasure = std::function<bool(const uint64_t delay_ps[kSides], double* round_trip)>;
RoundTripSetting calibrate_round_trip(Checks& checks, const uint64_t start_ps[kSides],
                                      const RoundTripMeasure& measure);

}  // namespace tb
