// Two-instance link harness: clocks, PHY and channel, AXI traffic, APB and checks

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vcll_link.h"
#include "cll_ref.h"
#include "verilated.h"
#ifdef TB_MODEL_B
#include "Vcll_link_b.h"
#endif
#ifdef TB_TRACE
#include "verilated_fst_c.h"
#endif

#ifndef TB_MAX_LANES
#define TB_MAX_LANES 4
#endif
#ifndef TB_NUM_VC
#define TB_NUM_VC 4
#endif
#ifndef TB_REPLAY_DEPTH
#define TB_REPLAY_DEPTH 128
#endif
#ifndef TB_REORDER_DEPTH
#define TB_REORDER_DEPTH 128
#endif
#ifndef TB_B_REPLAY_DEPTH
#define TB_B_REPLAY_DEPTH TB_REPLAY_DEPTH
#endif
#ifndef TB_B_REORDER_DEPTH
#define TB_B_REORDER_DEPTH TB_REORDER_DEPTH
#endif

namespace tb {

constexpr int kLanes = TB_MAX_LANES;
constexpr int kChannels = TB_NUM_VC;
constexpr int kWordBytes = 32;
constexpr int kAxisBytes = 64;
constexpr int kAxisSlots = 4;
constexpr int kSlotBytes = 16;
constexpr int kMaxMessageSlots = 16;
constexpr uint64_t kCorePeriod = 2778;  // ps
constexpr uint64_t kLanePeriod = 4000;  // ps
constexpr int kSides = 2;               // 0 is instance A, 1 is instance B

using LaneWord = std::array<uint8_t, kWordBytes>;

// Sizes of each end as built, A first
constexpr int kReplayDepth[kSides] = {TB_REPLAY_DEPTH, TB_B_REPLAY_DEPTH};
constexpr int kReorderDepth[kSides] = {TB_REORDER_DEPTH, TB_B_REORDER_DEPTH};

// Ports of cll_link by name
#define TB_LINK_PORTS(X)                                                                                           \
  X(clk_i) X(rst_ni) X(lane_clk_i) X(lane_rst_ni) X(s_axis_tvalid_i) X(s_axis_tready_o) X(s_axis_tdata_i)          \
  X(s_axis_tkeep_i) X(s_axis_tlast_i) X(m_axis_tvalid_o) X(m_axis_tready_i) X(m_axis_tdata_o) X(m_axis_tkeep_o)    \
  X(m_axis_tlast_o) X(phy_tx_data_o) X(phy_tx_valid_o) X(phy_rx_data_i) X(phy_rx_valid_i) X(phy_lock_i)            \
  X(phy_sig_det_i) X(phy_rst_req_o) X(phy_rst_ack_i) X(psel_i) X(penable_i) X(pwrite_i) X(paddr_i) X(pprot_i)       \
  X(pwdata_i) X(pstrb_i) X(prdata_o) X(pready_o) X(pslverr_o) X(irq_o)

// One end's model, reached through references to its ports. B built with its
// own parameters is another class (Vcll_link_b) with ports of the same types.
class LinkModel {
 public:
  template <class Model>
  explicit LinkModel(std::shared_ptr<Model> model)
      : owner_(model)
#define TB_PORT_BIND(name) , name(model->name)
            TB_LINK_PORTS(TB_PORT_BIND)
#undef TB_PORT_BIND
  {
    Model* raw = model.get();
    eval = [raw] { raw->eval(); };
    final = [raw] { raw->final(); };
#ifdef TB_TRACE
    trace = [raw](VerilatedFstC* file, int levels) { raw->trace(file, levels); };
#endif
  }

 private:
  std::shared_ptr<void> owner_;

 public:
#define TB_PORT_REF(name) decltype(Vcll_link::name)& name;
  TB_LINK_PORTS(TB_PORT_REF)
#undef TB_PORT_REF
  std::function<void()> eval;
  std::function<void()> final;
#ifdef TB_TRACE
  std::function<void(VerilatedFstC*, int)> trace;
#endif
};

// Raised to end a test early; the message says why
class TestAbort : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

class Checks {
 public:
  bool check(bool ok, const std::string& name, const std::string& detail = "");
  void note(const std::string& text);
  int passed() const { return passed_; }
  int failed() const { return failed_; }
  bool quiet_passes = false;  // print failures only

 private:
  int passed_ = 0;
  int failed_ = 0;
};

// Message bytes: slot 0 holds an identifying header, the rest is seeded noise
struct MessageHeader {
  bool valid = false;
  int side = 0;
  int channel = 0;
  int slots = 0;
  uint32_t index = 0;
};

std::vector<uint8_t> make_message(uint64_t seed, int side, int channel, uint32_t index, int slots);
void seal_message(std::vector<uint8_t>* bytes);
MessageHeader parse_header(const uint8_t* slot0);
std::string describe(const MessageHeader& header);

// Messages accepted at one slave port, kept for the scoreboard and the wire check
struct SentMessage {
  std::vector<uint8_t> bytes;
  uint32_t index = 0;
  uint64_t first_time = 0;  // ps, first beat accepted
  bool complete = false;
  bool aborted = false;  // cut by a reset of the sending side
};

// Per source channel: exactly-once, in-order delivery at the partner's master port
class ChannelScoreboard {
 public:
  std::vector<SentMessage> sent;
  uint64_t loss_before = 0;   // messages first accepted before this may be lost
  bool loss_open = false;     // a partner reset whose end is not known yet
  int truncations_allowed = 0;

  uint64_t delivered = 0, lost = 0, truncated = 0, errors = 0;

  bool may_lose(const SentMessage& message) const;
  bool deliver(const std::vector<uint8_t>& bytes, std::string* error);
  size_t outstanding() const;  // not yet delivered and not allowed to be lost
  size_t undelivered() const { return sent.size() - cursor_; }

 private:
  size_t cursor_ = 0;
};

struct SourceConfig {
  bool enabled = false;
  int min_slots = 1;
  int max_slots = kMaxMessageSlots;
  std::vector<int> slot_choices;  // when set, message sizes are drawn from it
  double valid_prob = 1.0;        // chance to offer a beat in a free cycle
  bool every_other_cycle = false;
  double null_slot_prob = 0.0;   // chance a beat carries null slots
  double empty_last_prob = 0.0;  // chance a message ends with an empty TLAST beat
  int empty_last_pause_min = 24;
  int empty_last_pause_max = 64;
  int message_gap_max = 0;  // idle cycles between messages
  uint64_t max_messages = UINT64_MAX;
  double training_payload_prob = 0.0;  // message slots copied from a valid training word
  int empty_messages = 0;              // words with no kept slot and TLAST to offer between messages
  int null_words = 0;                  // words with no kept slot and no TLAST to offer between messages
  bool pause_null_words = false;       // such words in every cycle of the pause before an empty TLAST word
};

// AXI4-Stream source for one slave port
class Source {
 public:
  SourceConfig config;
  uint64_t accepted_messages = 0;
  uint64_t accepted_beats = 0;
  std::vector<uint64_t> empty_times;  // ps, each empty message taken
  uint64_t accepted_slots = 0;
  uint64_t empty_closes = 0;  // messages closed by a word with no kept slot after a pause

  void setup(int side, int channel, uint64_t seed, ChannelScoreboard* board, std::mt19937_64* rng);
  void drive(uint64_t now);
  void accept(uint64_t now);
  void abort_message();  // reset of the sending side
  bool force_offer = false;  // offer a beat at the next drive whatever the gaps
  bool busy() const { return presenting_ || in_message_; }
  bool mid_message() const { return in_message_ && !first_beat_; }  // some words of it accepted
  bool valid() const { return presenting_; }
  const uint8_t* data() const { return data_.data(); }
  uint8_t keep_slots() const { return keep_; }
  bool last() const { return last_; }

 private:
  void start_message();
  void build_beat();

  int side_ = 0;
  int channel_ = 0;
  uint64_t seed_ = 0;
  ChannelScoreboard* board_ = nullptr;
  std::mt19937_64* rng_ = nullptr;

  bool presenting_ = false;
  std::array<uint8_t, kAxisBytes> data_{};
  uint8_t keep_ = 0;
  bool last_ = false;

  bool in_message_ = false;
  bool empty_message_ = false;
  bool null_word_ = false;
  bool pause_word_ = false;
  bool first_beat_ = true;
  bool empty_last_ = false;
  bool empty_pending_ = false;
  std::vector<uint8_t> message_;
  int placed_slots_ = 0;
  int wait_cycles_ = 0;
  uint32_t next_index_ = 0;
};

// AXI4-Stream sink for one master port
class Sink {
 public:
  double ready_prob = 1.0;
  bool ready = true;

  void setup(int side, int channel, std::mt19937_64* rng) {
    side_ = side;
    channel_ = channel;
    rng_ = rng;
  }
  void drive();
  // One core edge: stability checks and the handshake. Returns true when a word moved.
  bool sample(bool valid, const uint8_t* data, const uint8_t* keep_bytes, bool last, std::string* error,
              bool* message_done);
  void reset();  // reset of the receiving side drops the partial message
  // The word on offer and not yet taken, as seen at the last edge
  bool holding() const { return held_; }
  int held_slots() const {
    int slots = 0;
    for (int k = 0; k < kAxisSlots; k++) slots += held_keep_[size_t(2 * k)] == 0xFF && held_keep_[size_t(2 * k + 1)] == 0xFF;
    return slots;
  }
  bool held_last() const { return held_last_; }
  std::vector<uint8_t> message;
  uint64_t words = 0;
  int last_slots = 0;  // kept slots of the latest word taken
  int max_message_slots = kMaxMessageSlots;
  bool truncation_allowed = false;  // the partner restarted, so a message may close with an empty word

 private:
  int side_ = 0;
  int channel_ = 0;
  std::mt19937_64* rng_ = nullptr;
  bool held_ = false;
  std::array<uint8_t, kAxisBytes> held_data_{};
  std::array<uint8_t, kAxisBytes / 8> held_keep_{};
  bool held_last_ = false;
};

// APB4 master
struct ApbOp {
  uint16_t address = 0;
  bool write = false;
  uint32_t wdata = 0;
  uint8_t strobe = 0xF;
  uint8_t prot = 0;
  bool strobe_on_read = false;  // a read drives PSTRB too
  bool selected = true;         // false: the same signals with PSEL low, so no transfer
  bool done = false;
  uint32_t rdata = 0;
  bool error = false;
  uint64_t wait_cycles = 0;
};

class ApbDriver {
 public:
  void drive(LinkModel* model, bool in_reset);
  void sample(LinkModel* model);
  void submit(ApbOp* op) { queue_.push_back(op); }
  bool idle() const { return queue_.empty() && state_ == State::kIdle; }
  void hold_access_in_reset(uint16_t address);  // PSEL and PENABLE high while reset is asserted
  void drop();

 private:
  enum class State { kIdle, kSetup, kAccess, kHeld };
  State state_ = State::kIdle;
  std::deque<ApbOp*> queue_;
  uint16_t held_address_ = 0;
};

// Channel errors for one direction
struct ErrorConfig {
  double symbol_error_rate = 0.0;  // per byte
  double burst_rate = 0.0;         // per lane word, a burst of up to 8 bytes
  double flit_corrupt_rate = 0.0;  // per flit, every codeword beyond repair
  double flit_share = 0.0;         // bursts placed at random to keep this share of flits damaged
  int flit_burst_min = 1;          // flits in a row when a flit is corrupted
  int flit_burst_max = 1;
};

// One direction of the channel, from the sender's transmit lanes to the receiver's
class Channel {
 public:
  int lane_map[kLanes];           // sender physical lane to receiver physical lane
  uint64_t delay[kLanes];         // ps, by sender lane
  bool lost[kLanes] = {};         // by receiver lane
  ErrorConfig errors;
  uint64_t symbol_errors = 0, bursts = 0, corrupted_flits = 0, overruns = 0;
  // Sees every word sent, by sender lane; returning true loses that word (its check fails)
  std::function<bool(int lane, const LaneWord& word, uint64_t now)> word_hook;

  void setup(uint64_t base_delay, const int skew_words[kLanes], bool reversed, std::mt19937_64* rng);
  uint64_t push(const LaneWord words[kLanes], unsigned valid_mask, uint64_t now);
  void deliver(uint64_t now, LaneWord out[kLanes], unsigned* valid_mask, uint64_t column[kLanes]);
  // Damage the words of columns first..last still in flight, every codeword beyond repair
  bool corrupt_columns(uint64_t first, uint64_t last);
  // Swap one word of columns first..last still in flight for another
  bool replace_word(uint64_t first, uint64_t last, const LaneWord& from, const LaneWord& to);
  // Any error put into columns first..last, or a lane lost while they were sent
  bool damaged(uint64_t first, uint64_t last) const;
  // Count columns first..last as damaged, for errors a test writes in itself
  void mark_damaged(uint64_t first, uint64_t last);
  void clear();

  // PHY gap on a receiver lane: valid low until the given time (ps), with lock and
  // signal detect up. Words that reach the lane meanwhile wait in the PHY and then
  // follow one a cycle, so the lane runs late until the sender pauses. A reset
  // request to the PHY lane empties what it holds, and drops whatever reaches the
  // lane for the rest of the gap.
  void hold(int lane, uint64_t until);
  void phy_reset(int lane, uint64_t now);
  bool late(int lane) const { return late_[lane]; }

 private:
  struct InFlight {
    uint64_t arrive;
    uint64_t column;
    LaneWord word;
  };
  std::deque<InFlight> queue_[kLanes];  // by receiver lane
  std::vector<bool> damaged_ = std::vector<bool>(1u << 16);  // by column, a ring
  uint64_t next_column_ = 0;
  std::mt19937_64* rng_ = nullptr;
  uint64_t hold_until_[kLanes] = {};
  bool late_[kLanes] = {};
  bool emptied_[kLanes] = {};
};

// PHY status and reset handshake for one lane
struct PhyLane {
  int ack_delay = 6;
  int lock_delay = 20;
  bool ack_withheld = false;  // no acknowledge while set; the count starts once it is cleared
  bool lock_forced_low = false;    // lock low at the port while set, words and signal detect as usual
  bool signal_forced_low = false;  // signal detect low at the port while set, words and lock as usual

  // Drawn timing, used when rng is set: the acknowledge comes ack_min to ack_max
  // lane cycles after the request is first seen, and drops drop_min to drop_max
  // lane cycles after the request has fallen. A request that falls while the core
  // is in reset keeps its acknowledge until the core reset has ended.
  std::mt19937_64* rng = nullptr;
  int ack_min = 3, ack_max = 40;
  int drop_min = 2, drop_max = 11;

  bool ack = false;
  bool lock = false;
  bool req_seen = false;
  int count = 0;
  int drop_left = 0;  // lane cycles until a held acknowledge drops
  uint64_t violations = 0;
  uint64_t resets = 0;
  // core_in_reset holds a dropping acknowledge; withdraw_allowed marks a core
  // reset, which may take a request down before its acknowledge
  void step(bool req, bool lane_lost, bool lane_in_reset, bool core_in_reset = false,
            bool withdraw_allowed = false);
};

// Decodes one direction's lane words at the sender's PHY transmit port
struct FlitInfo {
  int side;  // sender
  bool is_new;
  bool is_replay;
  cll_ref::Lcw lcw;
  const uint8_t* flit;
  uint64_t first_column, last_column;
  uint64_t first_time;  // ps, first column
  uint64_t time;        // ps, last column
};

class WireMonitor {
 public:
  WireMonitor();
  void setup(int side, int replay_depth, int num_vc);
  void column(const LaneWord words[kLanes], unsigned valid_mask, uint64_t column_id, uint64_t now);
  void quiet_column();  // a lane cycle without a word, outside a flit stream

  std::function<void(const FlitInfo&)> on_flit;
  std::function<void(int side, const std::string&)> on_error;
  std::function<void(int side, uint8_t flags)> on_training_flags;
  cll_ref::WireChecker wire{128};
  std::unique_ptr<cll_ref::PackChecker> pack;
  bool pack_enabled = true;
  int replay_log2 = 0, reorder_log2 = 0;  // the sender's sizes, as its training words give them
  bool restart_pending = false;
  bool debug = false;

  bool in_flits() const { return mode_ == Mode::kFlits; }
  int width() const { return width_; }
  uint64_t trainings = 0;
  uint64_t session_flits = 0;  // flits since the latest training
  uint64_t flits = 0, new_data = 0, new_slots = 0, idle = 0, replays = 0;
  uint64_t gaps = 0;       // columns without a word while sending flits
  uint64_t cut_flits = 0;  // flits that stopped part way, legal only before training
  uint64_t first_flit_time = 0;  // ps, first flit after the latest training
  uint64_t fresh_restarts = 0;
  uint64_t errors = 0;
  uint64_t window_new_data = 0, window_slots = 0;
  void start_window() {
    window_new_data = 0;
    window_slots = 0;
  }

 private:
  enum class Mode { kTraining, kFlits };
  bool try_order(const std::vector<int>& order);
  bool find_order();
  void training_column(const LaneWord words[kLanes], unsigned valid_mask);
  void training_word(int lane, const uint8_t* word, const cll_ref::TsWord& ts);
  void finish_flit();
  void error(const std::string& text);
  void trace(const std::string& text, unsigned mask);

  int side_ = 0;
  int num_vc_ = 4;
  Mode mode_ = Mode::kTraining;
  bool start_seen_ = false;
  int width_ = 0;
  int start_width_ = 0;
  std::vector<int> flit_lanes_;  // physical lanes carrying flit data
  std::vector<int> order_;       // logical lane to physical lane, once known
  std::vector<std::array<LaneWord, kLanes>> columns_;
  std::vector<unsigned> column_masks_;
  uint64_t first_column_ = 0, last_column_ = 0;
  uint64_t first_time_ = 0, last_time_ = 0;
  bool first_flit_pending_ = false;
  bool cut_pending_ = false;
  bool dry_pending_ = false;     // an empty column while sending flits
  unsigned remnant_mask_ = 0;    // lanes of the flit stream just left, until an empty or training column
  bool index_known_[kLanes] = {};  // a training word in the column before, on that lane
  uint16_t index_[kLanes] = {};
  uint8_t flit_[256];
};

}  // namespace tb
