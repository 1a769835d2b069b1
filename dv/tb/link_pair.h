// Two cll_link instances, A and B, joined through the channel model

#pragma once

#include <map>
#include <memory>

#include "harness.h"

#ifdef TB_TRACE
#include "verilated_fst_c.h"
#endif

namespace tb {

struct PairOptions {
  uint64_t seed = 1;
  bool trace = false;
  std::string trace_prefix;
  uint64_t channel_delay_cycles = 40;  // lane cycles each way
  uint64_t channel_delay_ps[kSides] = {};  // by sender, replaces the cycles when set
  int skew[kSides][kLanes] = {};       // words, by sender lane
  bool reversed[kSides] = {};          // channel crosses lanes, by sender
  int replay_depth = kReplayDepth[0];
  int replay_depth_b = kReplayDepth[1];
  uint64_t watchdog_cycles = 400000;  // core cycles without a delivered word
};

class LinkPair {
 public:
  LinkPair(Checks& checks, const PairOptions& options);
  ~LinkPair();

  Checks& checks;
  PairOptions options;
  std::mt19937_64 rng;
  Source source[kSides][kChannels];
  Sink sink[kSides][kChannels];
  ChannelScoreboard board[kSides][kChannels];  // by sending side
  Channel channel[kSides];                     // by sending side
  PhyLane phy[kSides][kLanes];
  WireMonitor monitor[kSides];  // by sending side
  ApbDriver apb[kSides];

  uint64_t now() const { return now_; }
  uint64_t core_cycles(int side) const { return domains_[side * 2].rising; }
  void run_cycles(uint64_t cycles);  // core cycles of A
  bool run_until(const std::function<bool()>& done, uint64_t max_cycles);

  void step_to_core_edge(int side);
  void step_to_lane_edge(int side);
  // Accesses on every core port of a side in the cycle that starts now
  void access_now(int side, ApbOp* op);
  void set_core_reset(int side, bool asserted);
  void set_lane_reset(int side, bool asserted);
  bool core_in_reset(int side) const { return core_reset_[side]; }
  bool irq(int side) const { return model_[side]->irq_o; }
  // Ports of one end between edges, for tests that probe combinational outputs
  LinkModel& ports(int side) { return *model_[side]; }
  void settle(int side) { eval(side); }
  bool phy_request(int side, int lane) const { return (model_[side]->phy_rst_req_o >> lane) & 1; }
  bool link_up(uint64_t min_flits = 16) const;
  bool wait_link_up(uint64_t max_cycles, const std::string& name);

  bool apb_read(int side, uint16_t address, uint32_t* data, bool* error, uint64_t max_cycles = 2000);
  bool apb_write(int side, uint16_t address, uint32_t data, uint8_t strobe, bool* error,
                 uint64_t max_cycles = 2000);

  void enable_sources(bool on);
  void set_ready_prob(double prob);
  bool drain(uint64_t max_cycles);
  void finish();  // end-of-test checks

  // Whole-flit corruption: a test hook, then the random rate of the channel's errors
  std::function<bool(const FlitInfo&)> corrupt_hook;
  // Every flit at a transmit port, whether it was damaged and when its last word reaches the partner
  std::function<void(const FlitInfo&, bool corrupted, uint64_t received)> flit_observer;
  uint64_t receive_time(int sender, const FlitInfo& info) const;
  // Every core edge of each slave port outside reset, before the handshake
  std::function<void(int side, int vc, bool valid, bool ready, int slots, uint64_t time)> slave_observer;
  // Every word taken at a master port
  std::function<void(int side, int vc, int slots, uint64_t time)> master_observer;
  uint64_t corrupted[kSides] = {};
  uint64_t sent_flits[kSides] = {};
  // A hook that rewrites a flit's link control in flight names what the partner will get
  void lcw_forged(const FlitInfo& info, const cll_ref::Lcw& lcw);

  // Receive latency at latency_side (B unless a test picks A), core cycles from
  // the last lane word to the first message word
  bool measure_latency = false;
  int latency_side = 1;
  std::vector<int> latencies;
  uint64_t latency_unmatched = 0;

  // Round trip from a new data flit at A's transmit port to the flit acking it arriving at A
  uint64_t rtt_min = UINT64_MAX, rtt_max = 0, rtt_samples = 0;

  // Test plan cover points that show at the ports and on the wire, written with
  // the design's coverage counts in a coverage build
  struct WireCover {
    uint32_t span_every_channel = 0;
    uint32_t nak_from_idle = 0;
    uint32_t credit_lost_at_zero = 0;
    uint32_t empty_word_close = 0;
    uint32_t stored_run_release = 0;
    uint32_t credit_512 = 0;
    uint32_t sent_wrap = 0;
    uint32_t fresh_ack = 0;
    uint32_t corrected_then_clean = 0;  // counted by the tests that place the damage
    uint32_t renak_several = 0;         // counted by the tests that drop the NAKs
    uint32_t stale_replay_old = 0;      // counted by the tests that force the replay
    uint32_t ack_behind_resume = 0;
    uint32_t build_passed = 0;          // every check up to the end of finish() passed
  } wire_cover;

  uint64_t delivered_words[kSides] = {};  // at the master ports of each side
  uint64_t delivered_slots[kSides] = {};
  uint64_t reset_violations = 0;
  std::vector<std::string> violation_log;

 private:
  struct Domain {
    int side;
    bool lane;
    uint64_t half;
    uint64_t phase;
    uint64_t next;
    bool level;
    uint64_t rising;
  };

  void step();
  void pre_edge(const Domain& domain);
  void post_edge(const Domain& domain);
  void eval(int side);
  void drive_core(int side);
  void drive_lane(int side);
  void sample_core(int side);
  void sample_lane(int side);
  void on_flit(const FlitInfo& info);
  void cover_flit(const FlitInfo& info, bool corrupt);
  void violation(const std::string& text);

  // Port rules of the interface specification at every edge (port_rules.cpp)
  void port_error(int side, const std::string& text);
  bool core_logic_in_reset(int side) const { return core_reset_[side] || core_since_release_[side] <= 2; }
  bool lane_logic_in_reset(int side) const { return lane_reset_[side] || lane_since_release_[side] <= 2; }
  void core_port_rules(int side);
  void lane_port_rules(int side, unsigned valid_mask);
  void phy_handshake_rules(int side, const LaneWord words[kLanes], unsigned valid_mask);
  void apb_transfer_rules(int side);
  void credit_field(const FlitInfo& info);
  void credit_taken(int side, int vc, int slots);
  void port_rules_reset(int side);
  void record_capture(int sender, uint64_t column, uint64_t time);
  uint64_t capture_time(int sender, uint64_t column) const;
  uint64_t core_edges_until(int side, uint64_t time) const;

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<LinkModel> model_[kSides];
#ifdef TB_TRACE
  std::unique_ptr<VerilatedFstC> trace_[kSides];
#endif
  Domain domains_[4];
  uint64_t now_ = 0;
  bool core_reset_[kSides] = {true, true};
  bool released_once_[kSides] = {};
  bool lane_reset_[kSides] = {true, true};
  uint64_t core_reset_lane_cycles_[kSides] = {};
  uint64_t idle_cycles_ = 0;

  // Words on each receiver lane and their column ids, for the latency probe
  uint64_t presented_column_[kSides][kLanes] = {};
  unsigned presented_mask_[kSides] = {};
  struct Capture {
    uint64_t column = UINT64_MAX;
    uint64_t time = 0;
  };
  std::vector<Capture> capture_[kSides];  // by sender

  // Per master port: edge at which the current word became visible
  uint64_t visible_since_[kSides][kChannels] = {};
  bool visible_[kSides][kChannels] = {};

  bool in_message_[kSides][kChannels] = {};  // wire view, new data flits
  std::map<uint64_t, uint64_t> probes_;      // sender, channel and index to last column

  bool rtt_sent_valid_[1024] = {};
  uint64_t rtt_sent_time_[1024] = {};
  uint16_t rtt_last_ack_ = 1023;

  uint64_t relink_trainings_[kSides] = {};

  // Port rule state, by side
  uint64_t core_since_release_[kSides] = {};  // core edges since the reset input rose
  uint64_t lane_since_release_[kSides] = {};
  bool apb_setup_in_reset_[kSides] = {true, true};
  int apb_waits_[kSides] = {};
  uint32_t irq_enable_[kSides] = {};    // IRQ_ENABLE as written
  unsigned lane_disable_[kSides] = {};  // CONTROL.LANE_DISABLE as written
  uint64_t disabled_at_[kSides][kLanes] = {};
  unsigned disable_waits_active_[kSides] = {};  // set outside active, checked from the next active
  int irq_stray_[kSides] = {};
  int request_after_ack_[kSides][kLanes] = {};

  // PHY reset handshake of each lane as seen at the ports, and the lanes that
  // completed one in the detect before the side's latest training
  struct Handshake {
    bool request = false, ack = false;
    bool acked = false;         // acknowledge seen while the request was high
    bool awaiting_drop = false;  // request fell after its acknowledge, which is still high
    bool complete = false;
    uint64_t request_fell = 0, ack_fell = 0;
  };
  Handshake handshake_[kSides][kLanes];
  uint64_t quiet_columns_[kSides] = {UINT64_MAX / 2, UINT64_MAX / 2};
  uint64_t quiet_since_[kSides] = {};
  unsigned lanes_reset_[kSides] = {};  // lanes with their own handshake when the training began
  bool training_open_[kSides] = {};
  bool mask_checked_[kSides] = {};
  uint64_t handshakes_seen_ = 0, masks_judged_ = 0;

  // Credit at each slave port as the partner's wire has offered it, in slots and
  // unwrapped. Fields count from the partner's first training after a core reset,
  // and a partner that restarts counts its slots again from its first flit.
  struct CreditView {
    bool known = false;
    uint8_t field = 0;
    bool wire_known = false;  // the field as sent, before any forgery
    uint8_t wire_field = 0;
    int64_t limit = 0;
    int64_t sent = 0;
    bool exempt = false;  // rest of a message dropped at a partner restart
  };
  struct CreditField {
    uint64_t arrival;
    int vc;
    uint8_t credit;
  };
  CreditView credit_[kSides][kChannels];
  std::deque<CreditField> credit_pending_[kSides];  // by receiving side
  uint64_t credit_fields_after_[kSides] = {};       // partner trainings before the fields that count
  bool credit_suspended_[kSides] = {};
  bool forged_ = false;
  int forged_side_ = 0;
  uint64_t forged_column_ = 0;
  cll_ref::Lcw forged_lcw_{};
  uint64_t credit_words_checked_ = 0, apb_transfers_checked_ = 0;
  int64_t least_credit_left_ = INT64_MAX;
  uint64_t credit_restart_after_[kSides] = {};

  // Cover point state, by sender
  bool spanned_[kSides][kChannels] = {};
  int nak_watch_[kSides] = {-1, -1};
  bool idle_only_[kSides] = {};
  bool credit_known_[kSides][kChannels] = {};
  uint8_t credit_field_[kSides][kChannels] = {};
  bool credit_cover_off_ = false;  // the slot counts restart with a core reset
  int run_watch_[kSides] = {-1, -1};
  int run_stored_[kSides] = {};
  int burst_left_[kSides] = {};

  // Failed flits by sender, and the count at each good idle once the partner has taken it in
  uint64_t failed_flits_[kSides] = {};
  uint64_t failed_before_idle_[kSides] = {};
  std::deque<std::pair<uint64_t, uint64_t>> idle_marks_[kSides];
};

}  // namespace tb
