// NAKs of each missing number on a receiver's wire against the re-NAK bounds

#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "link_pair.h"

namespace tb {

// Three flit times of a width in core cycles, rounded up, and the re-NAK
// interval I, which adds them to the RENAK_INTERVAL register value
uint64_t three_flit_cycles(int width);
uint64_t renak_cycles(uint64_t renak_interval, int width);

class NakBound {
 public:
  // The receiver is the side whose transmit flits carry the NAKs, about the
  // partner's sequence numbers. renak_interval is the receiver's register
  // value, and each record takes I at the width trained when it opened.
  NakBound(LinkPair& pair, int receiver, uint64_t renak_interval);

  // Every flit at either transmit port, in wire order
  void observe(const FlitInfo& info, bool corrupted, uint64_t received);
  void finish();  // closes every open record

  // NAKs naming one number while it stayed missing
  struct Record {
    uint16_t seq = 0;
    uint64_t first = 0;            // ps, first NAK of either kind
    uint64_t last_selective = 0;   // ps
    uint64_t first_gbn = 0, last_gbn = 0;
    int width = 0;
    int selective = 0, gbn = 0;
    int selective_bound = 0, gbn_bound = 0;
    bool ok = true;
  };
  void judge(Record* record) const;
  std::string describe(const Record& record) const;

  // Latest record of a number, open or closed, or null
  const Record* find(uint16_t seq) const;

  std::vector<Record> closed;
  uint64_t selective_sent = 0, gbn_sent = 0;
  uint64_t gbn_first = 0;  // go-back-N NAKs that were the first to name their number
  uint64_t violations = 0;
  int selective_max = 0, gbn_max = 0;
  std::vector<std::string> violation_text;  // the first few

  // Wire time between two NAK flits can differ from the time their flits were
  // taken by this much, because of the lane FIFO crossing
  static constexpr uint64_t kSlackCycles = 8;

 private:
  void close(uint16_t seq);
  void close_all();

  LinkPair& pair_;
  int receiver_;
  uint64_t interval_;
  std::map<uint16_t, Record> open_;
  struct Arrival {
    uint64_t time;  // ps, at the receiver
    uint16_t seq;
    bool is_data;  // first copy of a data flit, else a good idle flit
  };
  std::deque<Arrival> arrivals_;
  uint64_t trainings_[kSides] = {};
};

}  // namespace tb
