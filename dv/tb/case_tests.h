// Link tests on rates, degrade, retrain, fresh restart and first cycles after reset

#pragma once

#include <string>
#include <vector>

#include "link_pair.h"

namespace tb {

int test_rate(Checks& checks, uint64_t seed, bool trace);
int test_rate_rt400(Checks& checks, uint64_t seed, bool trace);
int test_degrade(Checks& checks, uint64_t seed, bool trace);
int test_retrain_stored(Checks& checks, uint64_t seed, bool trace);
int test_fresh_retry(Checks& checks, uint64_t seed, bool trace, bool marker_lost);
int test_first_cycle(Checks& checks, uint64_t seed, bool trace, int side, bool core);

// What channel 0 offers after its message in the null word cases
enum class NullWords { kFlit, kOpen, kIdle };
int test_null_words(Checks& checks, uint64_t seed, bool trace, NullWords mode);
int test_replay_limit_zero(Checks& checks, uint64_t seed, bool trace, bool renak_off);

// Replay limit 0 and re-NAK off at A, with a NAKed number held across a resume
struct LimitResume {
  const char* name;
  int resumes_lost;  // resumes after which the first copy of the lost flit is lost too; 0 loses B's NAKs instead
  bool renak_b;      // B's RENAK_INTERVAL 0 as well
  bool both;         // B at REPLAY_LIMIT 0 and RENAK_INTERVAL 0, with traffic and a loss of its own
  bool partner_retrain = false;  // B's retrain_req written once a NAK of the lost flit has been lost
  bool renak_a = false;          // A's RENAK_INTERVAL left at its reset value
};
int test_limit_resume(Checks& checks, uint64_t seed, bool trace, const LimitResume& variant);

// Replay limit 0 and re-NAK off, one loss per episode over a sweep of resume timing
struct LimitProbe {
  const char* name;
  bool both_ends;      // B at REPLAY_LIMIT 0 and RENAK_INTERVAL 0 too, with bursts and losses of its own
  int shift_span;      // PHY reset acknowledge delays swept over this many lane cycles either way
  int delay_ab = 0;    // channel delays in lane cycles by direction, the default when 0
  int delay_ba = 0;
  bool ready_loss = false;  // B's first words showing rx_ready lost, 0 to 7 of them, to move A's resume later
};
int test_limit_probe(Checks& checks, uint64_t seed, bool trace, const LimitProbe& variant);

namespace cases {

constexpr uint64_t kTrainCycles = 300000;

PairOptions options(uint64_t seed, bool trace, const std::string& name);
bool bring_up(LinkPair& pair, const std::string& name);
void traffic(LinkPair& pair, double valid_prob, double ready_prob);
std::string side_name(int side);
std::string hex(uint32_t value);

// Registers over APB; false when the access did not complete or had PSLVERR
bool read_reg(LinkPair& pair, int side, uint16_t address, uint32_t* value);
bool write_reg(LinkPair& pair, int side, uint16_t address, uint32_t value, uint8_t strobe = 0xF);
bool read_count(LinkPair& pair, int side, unsigned index, uint32_t* value);

struct Status {
  bool valid = false;
  unsigned state = 0, width = 0, lanes_locked = 0;
  bool reversed = false;
};
Status read_status(LinkPair& pair, int side);
std::string describe(const Status& status);

// Width and lane maps that training must reach, from the link training rules
struct LaneView {
  int width = 0;
  std::vector<int> tx_map, rx_map;
  bool reversed = false;
};
// wiring[s][l]: lane l of side s is wired to lane wiring[s][l] of the partner.
// working[s][p]: side s receives on lane p.
void expected_lanes(const int wiring[kSides][kLanes], const bool working[kSides][kLanes], int cap,
                    LaneView view[kSides]);

// Waits for a training that started after the given counts, in both directions
bool wait_retrained(LinkPair& pair, const uint64_t trainings[kSides], uint64_t max_cycles);

uint64_t flit_time_ps(int width);

// Notes each change of training word type, flags, width or advertised E on one side's lanes
class TrainingTrace {
 public:
  explicit TrainingTrace(Checks& checks) : checks_(checks) {}
  void word(int side, const LaneWord& word, uint64_t now);
  int limit = 80;

 private:
  Checks& checks_;
  int lines_ = 0;
  uint32_t last_[kSides] = {UINT32_MAX, UINT32_MAX};
};

}  // namespace cases
}  // namespace tb
