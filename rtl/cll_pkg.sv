// Caddis-LL shared parameters, formats and inter-unit types

`ifndef CLL_MAX_LANES
`define CLL_MAX_LANES 4
`endif
`ifndef CLL_NUM_VC
`define CLL_NUM_VC 4
`endif

package cll_pkg;

  // Build configuration
  localparam int unsigned MAX_LANES = `CLL_MAX_LANES;
  localparam int unsigned NUM_VC = `CLL_NUM_VC;
  localparam int unsigned DEF_REPLAY_DEPTH = 128;
  localparam int unsigned DEF_REORDER_DEPTH = 128;
  localparam int unsigned DEF_RX_VC_SLOTS = 512;

  localparam int unsigned LANE_IDX_W = (MAX_LANES > 1) ? $clog2(MAX_LANES) : 1;
  localparam int unsigned VC_IDX_W = (NUM_VC > 1) ? $clog2(NUM_VC) : 1;

  // Flit geometry
  localparam int unsigned FLIT_BYTES = 256;
  localparam int unsigned FLIT_BITS = FLIT_BYTES * 8;
  localparam int unsigned SLOT_BYTES = 16;
  localparam int unsigned SLOT_BITS = SLOT_BYTES * 8;
  localparam int unsigned FLIT_SLOTS = 14;
  localparam int unsigned PAYLOAD_BYTES = FLIT_SLOTS * SLOT_BYTES;
  localparam int unsigned PAYLOAD_BITS = PAYLOAD_BYTES * 8;
  localparam int unsigned LCW_BYTE = 224;
  localparam int unsigned CRC_BYTE = 232;
  localparam int unsigned PARITY_BYTE = 240;
  localparam int unsigned CRC_COVER_BYTES = CRC_BYTE;
  localparam int unsigned SLOT_CNT_W = 4;

  // Lanes and beats
  localparam int unsigned LANE_W = 256;
  localparam int unsigned LANE_BYTES = LANE_W / 8;
  localparam int unsigned SEGMENTS = FLIT_BYTES / LANE_BYTES;
  localparam int unsigned BEAT_BITS = LANE_W * MAX_LANES;
  localparam int unsigned BEAT_BYTES = BEAT_BITS / 8;
  localparam int unsigned BEATS_PER_FLIT = SEGMENTS / MAX_LANES;
  localparam int unsigned BEAT_IDX_W = (BEATS_PER_FLIT > 1) ? $clog2(BEATS_PER_FLIT) : 1;
  localparam int unsigned BEAT_SLOTS = BEAT_BYTES / SLOT_BYTES;
  localparam int unsigned WIDTH_LOG_W = 2;

  // Receive deskew
  localparam int unsigned MAX_SKEW_WORDS = 16;

  // Lane words a transmit lane FIFO may hold or have in flight beyond the
  // flit being issued. A pop reaches the sequencer after up to 2 core cycles,
  // the issue can wait up to BEATS_PER_FLIT - 1 cycles for its slot, the refill
  // is written 4 cycles after the decision and pops up to 12 ns later. That is
  // at most 9, 7 and 7 lane cycles at 4, 2 and 1 beats per flit, so 8, 6 and 6
  // words popped in the meantime must be covered.
  localparam int unsigned TX_LOOP_WORDS = (BEATS_PER_FLIT > 2) ? 8 : 6;

  // Transmit lane adapter beat buffer, for the rest of the flits being
  // written at narrow widths, two flits at most under the room rule
  localparam int unsigned TX_BUF_BEATS = 2 * BEATS_PER_FLIT;

  // AXI4-Stream message ports
  localparam int unsigned AXIS_DATA_W = 512;
  localparam int unsigned AXIS_KEEP_W = AXIS_DATA_W / 8;
  localparam int unsigned AXIS_SLOTS = AXIS_DATA_W / SLOT_BITS;
  localparam int unsigned MSG_MAX_BYTES = 256;
  localparam int unsigned MSG_MAX_SLOTS = MSG_MAX_BYTES / SLOT_BYTES;

  // APB4
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Sequence space and credits
  localparam int unsigned SEQ_W = 10;
  localparam int unsigned SEQ_SPACE = 1 << SEQ_W;
  localparam int unsigned SEQ_HALF = SEQ_SPACE / 2;
  localparam int unsigned CREDIT_W = 8;
  localparam int unsigned CREDIT_UNIT = 4;
  localparam int unsigned SLOT_ACC_W = 10;

  // Link control word, bytes 224 to 231, byte 224 holds bits 7:0
  typedef struct packed {
    logic [FLIT_SLOTS-1:0] slot_last;  // 63:50
    logic [SLOT_CNT_W-1:0] slot_count;  // 49:46
    logic [2:0] slot_vc;  // 45:43
    logic [CREDIT_W-1:0] credit;  // 42:35
    logic [2:0] credit_vc;  // 34:32
    logic nak_gbn;  // 31
    logic [SEQ_W-1:0] nak_seq;  // 30:21
    logic [SEQ_W-1:0] ack;  // 20:11
    logic [SEQ_W-1:0] seq;  // 10:1
    logic is_data;  // 0
  } cll_lcw_t;

  localparam int unsigned LCW_BITS = $bits(cll_lcw_t);

  // Slot map and payload of a packed flit, as the packer hands it over
  typedef struct packed {
    logic [FLIT_SLOTS-1:0] slot_last;
    logic [SLOT_CNT_W-1:0] slot_count;
    logic [2:0] slot_vc;
    logic [PAYLOAD_BITS-1:0] payload;
  } cll_tx_flit_t;

  // Beat stream between units: valid-qualified, no ready
  typedef struct packed {
    logic first;
    logic last;
    logic [BEAT_BITS-1:0] data;
  } cll_beat_t;

  // Flit status that travels with every beat after the decode section
  typedef struct packed {
    logic good;  // CRC passed and FEC did not flag it uncorrectable
    logic crc_fail;
    logic uncorrectable;
    logic corrected;
    logic train_seen;  // a lane word of this flit matched a training word
    logic [7:0] corrected_symbols;
  } cll_rx_status_t;

  // Receive beat with its flit's link control word and status attached
  typedef struct packed {
    logic first;
    logic last;
    cll_lcw_t lcw;
    cll_rx_status_t status;
    logic [BEAT_BITS-1:0] data;
  } cll_rx_beat_t;

  // Feedback fields of a good received flit, for the transmit side
  typedef struct packed {
    logic [SEQ_W-1:0] ack;
    logic [SEQ_W-1:0] nak_seq;
    logic nak_gbn;
    logic [2:0] credit_vc;
    logic [CREDIT_W-1:0] credit;
  } cll_feedback_t;

  // One NAK for the next outgoing flit
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic gbn;
  } cll_nak_t;

  // Credit field for the next outgoing flit
  typedef struct packed {
    logic [2:0] vc;
    logic [CREDIT_W-1:0] credit;
  } cll_credit_field_t;

  // Training word, one 256-bit lane word, byte 0 at bits 7:0
  localparam logic [63:0] TS_SYNC = 64'h1E78_E187_5A3C_C3A5;
  localparam int unsigned TS_CHECK_BYTES = 28;

  typedef enum logic [7:0] {
    TS_LOCK   = 8'h01,
    TS_CONFIG = 8'h02,
    TS_START  = 8'h03
  } cll_ts_type_e;

  typedef struct packed {
    logic [31:0] check;  // bytes 28-31, CRC-32 (zlib) of bytes 0-27
    logic [55:0] reserved;  // bytes 21-27, zero
    logic [7:0] width;  // byte 20, lanes proposed or agreed
    logic [15:0] expected_seq;  // bytes 18-19, E of the sender's receiver
    logic [7:0] flags;  // byte 17, see TS_FLAG_*
    logic [7:0] reorder_depth_log2;  // byte 16
    logic [7:0] replay_depth_log2;  // byte 15
    logic [7:0] num_vc;  // byte 14
    logic [7:0] max_lanes;  // byte 13
    logic [7:0] rx_lane_mask;  // byte 12, receive lanes locked, physical numbering
    logic [15:0] index;  // bytes 10-11, running word index
    logic [7:0] lane;  // byte 9, physical transmit lane
    logic [7:0] ts_type;  // byte 8
    logic [63:0] sync;  // bytes 0-7
  } cll_ts_word_t;

  localparam int unsigned TS_FLAG_FRESH = 0;
  localparam int unsigned TS_FLAG_FRESH_ACK = 1;
  localparam int unsigned TS_FLAG_RX_READY = 2;

  // Link training states
  typedef enum logic [2:0] {
    LT_RESET     = 3'd0,
    LT_DETECT    = 3'd1,
    LT_LOCK      = 3'd2,
    LT_CONFIGURE = 3'd3,
    LT_ACTIVE    = 3'd4,
    LT_RETRAIN   = 3'd5,
    LT_DOWN      = 3'd6
  } cll_lt_state_e;

  // Loss recovery
  // A first NAK goes out once more 9 or 10 outgoing flits later, so one burst of
  // up to eight lost flits cannot take both. A copy that cannot leave by then is
  // dropped, which bounds how late it reaches the sender's resend filter.
  localparam int unsigned NAK_COPY_SPACING = 9;
  localparam int unsigned NAK_COPY_LATEST = 10;
  localparam int unsigned NAK_COPY_DEPTH = 8;
  localparam int unsigned RESEND_FILTER_MAX = 20;
  localparam int unsigned RENAK_W = 17;

  // Three flit times of the trained width in core cycles, rounded up
  function automatic logic [5:0] three_flit_cycles(input logic [WIDTH_LOG_W-1:0] width_log2);
    case (width_log2)
      2'd0: return 6'd35;
      2'd1: return 6'd18;
      2'd2: return 6'd9;
      default: return 6'd5;
    endcase
  endfunction

  // Issue slots of the sender's resend filter. The window must outlast a copy
  // whose flit the FEC corrected (9 cycles late) and stay under the round trip
  // at x1, so it grows with the width.
  function automatic logic [4:0] resend_filter_slots(input logic [WIDTH_LOG_W-1:0] width_log2);
    case (width_log2)
      2'd0: return 5'd12;
      2'd1: return 5'd14;
      2'd2: return 5'd16;
      default: return 5'd20;
    endcase
  endfunction

  // Re-NAK interval in core cycles: the register value plus three flit times
  function automatic logic [RENAK_W-1:0] renak_cycles(input logic [15:0] renak_interval,
                                                      input logic [WIDTH_LOG_W-1:0] width_log2);
    return RENAK_W'(renak_interval) + RENAK_W'(three_flit_cycles(width_log2));
  endfunction

  // Link control broadcast by the training state machine
  typedef struct packed {
    logic active;  // flits flow in both directions
    logic flush;  // pulse at retrain start: empty the pipes between mux and reorder
    logic resume;  // pulse on entering active: resend from resume_seq
    logic [SEQ_W-1:0] resume_seq;  // E advertised by the partner
    logic partner_fresh;  // pulse with resume: partner restarted, drop old state
    logic [WIDTH_LOG_W-1:0] width_log2;  // link width is 1 << width_log2 lanes
    logic [MAX_LANES-1:0][LANE_IDX_W-1:0] tx_lane_map;  // logical to physical
    logic [MAX_LANES-1:0][LANE_IDX_W-1:0] rx_lane_map;  // logical to physical
  } cll_link_ctrl_t;

  // Register configuration
  typedef struct packed {
    logic link_enable;
    logic retrain_req;  // pulse
    logic [MAX_LANES-1:0] lane_disable;
    logic [15:0] replay_timeout;  // core cycles
    logic [7:0] replay_limit;
    logic [15:0] renak_interval;  // core cycles
    logic [19:0] train_timeout;  // core cycles per training step
    logic [3:0] retrain_bad_flits;  // bad flits in a row with training words
  } cll_cfg_t;

  // Event pulses and counts, one struct per unit, counted in cll_regs
  typedef struct packed {
    logic msg_empty;
    logic msg_long;
    logic msg_dropped_fresh;
    logic [NUM_VC-1:0] stall_credit;
  } cll_pk_events_t;

  typedef struct packed {
    logic data_flit;
    logic idle_flit;
    logic replay_flit;
    logic [SLOT_CNT_W-1:0] slots;
    logic nak_rx;
    logic gbn_rx;
    logic replay_timeout;
    logic proto_error;
    logic replay_limit;
    logic fresh_discard;
    logic [7:0] fresh_discard_count;
  } cll_tx_events_t;

  typedef struct packed {
    logic flit;
    logic crc_fail;
    logic uncorrectable;
    logic [7:0] corrected_symbols;
  } cll_dec_events_t;

  typedef struct packed {
    logic good_flit;
    logic data_flit;
    logic idle_flit;
    logic duplicate;
    logic overflow_gbn;
    logic nak_sent;
    logic renak;
    logic proto_error;
    logic fresh_discard;
  } cll_ro_events_t;

  typedef struct packed {
    logic [NUM_VC-1:0] buf_overflow;
    logic [NUM_VC-1:0] msg_truncated;
    logic [NUM_VC-1:0] msg_out;
  } cll_up_events_t;

  typedef struct packed {
    logic retrain;
    logic degrade;
    logic link_down;
    logic train_fail;
    logic lock_loss;
    logic partner_fresh;
  } cll_lt_events_t;

  // Status for the registers
  typedef struct packed {
    cll_lt_state_e state;
    logic [WIDTH_LOG_W-1:0] width_log2;
    logic [MAX_LANES-1:0] rx_lane_locked;
    logic lanes_reversed;
    logic [SEQ_W-1:0] tx_next_seq;
    logic [SEQ_W-1:0] tx_acked;
    logic [SEQ_W-1:0] rx_expected;
  } cll_status_t;

endpackage
