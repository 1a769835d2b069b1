// APB4 registers: configuration, status, saturating event counters, the error
// log and the interrupt. Read data and the slave error are captured at the end
// of the setup phase and returned in the access phase, so a transfer takes no
// wait state and PRDATA, PREADY and PSLVERR come from flops. Writes act in the
// access phase.

`include "cll_assert.svh"

module cll_regs
  import cll_pkg::*;
#(
    parameter int unsigned REPLAY_DEPTH  = DEF_REPLAY_DEPTH,
    parameter int unsigned REORDER_DEPTH = DEF_REORDER_DEPTH,
    parameter int unsigned RX_VC_SLOTS   = DEF_RX_VC_SLOTS
) (
    input logic clk_i,
    // The assertions sample rst_ni in their disable condition, no logic does
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // APB4 slave
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    // Every access is accepted whatever its protection attributes
    // verilator lint_off UNUSEDSIGNAL
    input  logic [           2:0] pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o,

    output cll_cfg_t    cfg_o,
    input  cll_status_t status_i,

    input cll_pk_events_t  pk_events_i,
    input cll_tx_events_t  tx_events_i,
    input cll_dec_events_t dec_events_i,
    input cll_ro_events_t  ro_events_i,
    input cll_up_events_t  up_events_i,
    input cll_lt_events_t  lt_events_i
);

  // Register map
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_PARAM = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_DEPTH = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIME = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONTROL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_REPLAY_TIMEOUT = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_REPLAY_LIMIT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_RENAK_INTERVAL = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRAIN_TIMEOUT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_RETRAIN_BAD_FLITS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQ_STATUS = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_STATUS = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_DATA = 12'h04C;
  localparam logic [3:0] COUNTER_PAGE = 4'h1;

  localparam logic [31:0] ID_VALUE = 32'h434C_4C01;

  // Reset values
  localparam logic [15:0] RESET_REPLAY_TIMEOUT = 16'd1024;
  localparam logic [7:0] RESET_REPLAY_LIMIT = 8'd8;
  localparam logic [15:0] RESET_RENAK_INTERVAL = 16'd200;
  localparam logic [19:0] RESET_TRAIN_TIMEOUT = 20'd100000;
  localparam logic [3:0] RESET_RETRAIN_BAD_FLITS = 4'd4;

  // Counters at 0x100 + 4 * index
  localparam int unsigned COUNTERS = 36;
  localparam int unsigned INCREMENT_W = 8;

  // Interrupt status bits
  localparam int unsigned IRQ_ERROR = 0;
  localparam int unsigned IRQ_LOG_OVERFLOW = 1;
  localparam int unsigned IRQ_LINK_DOWN = 2;
  localparam int unsigned IRQ_RETRAIN = 3;
  localparam int unsigned IRQ_DEGRADE = 4;
  localparam int unsigned IRQ_PARTNER_FRESH = 5;
  localparam int unsigned IRQ_LINK_UP = 6;
  localparam int unsigned IRQ_BITS = 7;

  localparam int unsigned LOG_DEPTH = 8;
  localparam int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH + 1);

  function automatic logic [INCREMENT_W-1:0] ones(input logic [NUM_VC-1:0] bits);
    logic [INCREMENT_W-1:0] count;
    count = '0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      count = count + INCREMENT_W'(bits[vc]);
    end
    return count;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] current, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] result;
    for (int i = 0; i < 4; i++) begin
      result[i*8+:8] = strobe[i] ? data[i*8+:8] : current[i*8+:8];
    end
    return result;
  endfunction

  // Event and status registers
  cll_pk_events_t pk_events_q;
  cll_tx_events_t tx_events_q;
  cll_dec_events_t dec_events_q;
  cll_ro_events_t ro_events_q;
  cll_up_events_t up_events_q;
  cll_lt_events_t lt_events_q;
  cll_status_t status_q;
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pk_events_q  <= '0;
      tx_events_q  <= '0;
      dec_events_q <= '0;
      ro_events_q  <= '0;
      up_events_q  <= '0;
      lt_events_q  <= '0;
      status_q     <= '0;
      active_q     <= 1'b0;
    end else begin
      pk_events_q  <= pk_events_i;
      tx_events_q  <= tx_events_i;
      dec_events_q <= dec_events_i;
      ro_events_q  <= ro_events_i;
      up_events_q  <= up_events_i;
      lt_events_q  <= lt_events_i;
      status_q     <= status_i;
      active_q     <= status_q.state == LT_ACTIVE;
    end
  end

  // APB transfer
  logic ready_q;
  logic capture;
  logic complete;
  logic write;
  logic [APB_DATA_W-1:0] rdata_q;
  logic error_q;
  logic pop_armed_q;

  assign capture = psel_i && !ready_q;
  assign complete = psel_i && penable_i && ready_q;
  assign write = complete && pwrite_i && !error_q;

  // Read decode
  logic [LOG_COUNT_W-1:0] log_count;
  logic log_overflow;
  logic [31:0] log_head;
  logic [31:0] time_q;
  logic [COUNTERS-1:0][31:0] counter_q;
  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_enable_q;
  logic link_enable_q;
  logic [MAX_LANES-1:0] lane_disable_q;
  logic [15:0] replay_timeout_q;
  logic [7:0] replay_limit_q;
  logic [15:0] renak_interval_q;
  logic [19:0] train_timeout_q;
  logic [3:0] retrain_bad_flits_q;

  logic [31:0] read_value;
  logic mapped;
  logic writable;
  logic counter_hit;
  logic [5:0] counter_index;

  assign counter_index = paddr_i[7:2];
  assign counter_hit = (paddr_i[11:8] == COUNTER_PAGE) && (32'(counter_index) < COUNTERS) &&
      (paddr_i[1:0] == 2'b00);

  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    writable = 1'b0;
    if (counter_hit) begin
      read_value = counter_q[counter_index];
      writable   = 1'b1;
    end else begin
      unique case (paddr_i)
        ADDR_ID: read_value = ID_VALUE;
        ADDR_PARAM: read_value = {16'd0, 8'(NUM_VC), 8'(MAX_LANES)};
        ADDR_DEPTH: read_value = {2'd0, 10'(RX_VC_SLOTS), 10'(REORDER_DEPTH), 10'(REPLAY_DEPTH)};
        ADDR_TIME: read_value = time_q;
        ADDR_CONTROL: begin
          read_value[0] = link_enable_q;
          read_value[8+:MAX_LANES] = lane_disable_q;
          writable = 1'b1;
        end
        ADDR_REPLAY_TIMEOUT: begin
          read_value[15:0] = replay_timeout_q;
          writable = 1'b1;
        end
        ADDR_REPLAY_LIMIT: begin
          read_value[7:0] = replay_limit_q;
          writable = 1'b1;
        end
        ADDR_RENAK_INTERVAL: begin
          read_value[15:0] = renak_interval_q;
          writable = 1'b1;
        end
        ADDR_TRAIN_TIMEOUT: begin
          read_value[19:0] = train_timeout_q;
          writable = 1'b1;
        end
        ADDR_RETRAIN_BAD_FLITS: begin
          read_value[3:0] = retrain_bad_flits_q;
          writable = 1'b1;
        end
        ADDR_STATUS: begin
          read_value[2:0] = status_q.state;
          read_value[4+:WIDTH_LOG_W] = status_q.width_log2;
          read_value[6] = status_q.lanes_reversed;
          read_value[8+:MAX_LANES] = status_q.rx_lane_locked;
        end
        ADDR_SEQ_STATUS: begin
          read_value = {2'd0, status_q.rx_expected, status_q.tx_acked, status_q.tx_next_seq};
        end
        ADDR_IRQ_STATUS: begin
          read_value[IRQ_BITS-1:0] = irq_status_q;
          writable = 1'b1;
        end
        ADDR_IRQ_ENABLE: begin
          read_value[IRQ_BITS-1:0] = irq_enable_q;
          writable = 1'b1;
        end
        ADDR_LOG_STATUS: begin
          read_value[LOG_COUNT_W-1:0] = log_count;
          read_value[8] = log_overflow;
          writable = 1'b1;
        end
        ADDR_LOG_DATA: read_value = log_head;
        default: mapped = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      rdata_q     <= '0;
      error_q     <= 1'b0;
      pop_armed_q <= 1'b0;
    end else begin
      ready_q <= capture;
      if (capture) begin
        rdata_q     <= pwrite_i ? '0 : read_value;
        error_q     <= !mapped || (pwrite_i && !writable);
        pop_armed_q <= !pwrite_i && (paddr_i == ADDR_LOG_DATA) && (log_count != '0);
      end
    end
  end

  assign prdata_o  = rdata_q;
  assign pready_o  = ready_q;
  assign pslverr_o = ready_q && error_q;

  // Register writes
  logic [31:0] write_data;
  logic clear_counters;
  logic retrain_q;

  assign write_data = merge(read_value, pwdata_i, pstrb_i);
  assign clear_counters = write && (paddr_i == ADDR_CONTROL) && write_data[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_enable_q       <= 1'b1;
      lane_disable_q      <= '0;
      retrain_q           <= 1'b0;
      replay_timeout_q    <= RESET_REPLAY_TIMEOUT;
      replay_limit_q      <= RESET_REPLAY_LIMIT;
      renak_interval_q    <= RESET_RENAK_INTERVAL;
      train_timeout_q     <= RESET_TRAIN_TIMEOUT;
      retrain_bad_flits_q <= RESET_RETRAIN_BAD_FLITS;
      irq_enable_q        <= '0;
    end else begin
      retrain_q <= write && (paddr_i == ADDR_CONTROL) && write_data[1];
      if (write) begin
        unique case (paddr_i)
          ADDR_CONTROL: begin
            link_enable_q  <= write_data[0];
            lane_disable_q <= write_data[8+:MAX_LANES];
          end
          ADDR_REPLAY_TIMEOUT: replay_timeout_q <= write_data[15:0];
          ADDR_REPLAY_LIMIT: replay_limit_q <= write_data[7:0];
          ADDR_RENAK_INTERVAL: renak_interval_q <= write_data[15:0];
          ADDR_TRAIN_TIMEOUT: train_timeout_q <= write_data[19:0];
          ADDR_RETRAIN_BAD_FLITS: retrain_bad_flits_q <= write_data[3:0];
          ADDR_IRQ_ENABLE: irq_enable_q <= write_data[IRQ_BITS-1:0];
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    cfg_o = '0;
    cfg_o.link_enable = link_enable_q;
    cfg_o.retrain_req = retrain_q;
    cfg_o.lane_disable = lane_disable_q;
    cfg_o.replay_timeout = replay_timeout_q;
    cfg_o.replay_limit = replay_limit_q;
    cfg_o.renak_interval = renak_interval_q;
    cfg_o.train_timeout = train_timeout_q;
    cfg_o.retrain_bad_flits = retrain_bad_flits_q;
  end

  // Timestamp
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 32'd1;
    end
  end

  // Counter increments
  logic [COUNTERS-1:0][INCREMENT_W-1:0] increment;

  always_comb begin
    increment     = '0;
    increment[0]  = INCREMENT_W'(tx_events_q.data_flit);
    increment[1]  = INCREMENT_W'(tx_events_q.idle_flit);
    increment[2]  = INCREMENT_W'(tx_events_q.replay_flit);
    increment[3]  = INCREMENT_W'(tx_events_q.slots);
    increment[4]  = INCREMENT_W'(tx_events_q.nak_rx);
    increment[5]  = INCREMENT_W'(tx_events_q.gbn_rx);
    increment[6]  = INCREMENT_W'(tx_events_q.replay_timeout);
    increment[7]  = INCREMENT_W'(tx_events_q.proto_error);
    increment[8]  = INCREMENT_W'(tx_events_q.replay_limit);
    increment[9]  = tx_events_q.fresh_discard ? tx_events_q.fresh_discard_count : '0;
    increment[10] = ones(pk_events_q.stall_credit);
    increment[11] = INCREMENT_W'(pk_events_q.msg_empty);
    increment[12] = INCREMENT_W'(pk_events_q.msg_long);
    increment[13] = INCREMENT_W'(pk_events_q.msg_dropped_fresh);
    increment[14] = INCREMENT_W'(dec_events_q.flit);
    increment[15] = INCREMENT_W'(dec_events_q.crc_fail);
    increment[16] = INCREMENT_W'(dec_events_q.uncorrectable);
    increment[17] = dec_events_q.corrected_symbols;
    increment[18] = INCREMENT_W'(ro_events_q.good_flit);
    increment[19] = INCREMENT_W'(ro_events_q.data_flit);
    increment[20] = INCREMENT_W'(ro_events_q.idle_flit);
    increment[21] = INCREMENT_W'(ro_events_q.duplicate);
    increment[22] = INCREMENT_W'(ro_events_q.overflow_gbn);
    increment[23] = INCREMENT_W'(ro_events_q.nak_sent);
    increment[24] = INCREMENT_W'(ro_events_q.renak);
    increment[25] = INCREMENT_W'(ro_events_q.proto_error);
    increment[26] = INCREMENT_W'(ro_events_q.fresh_discard);
    increment[27] = ones(up_events_q.buf_overflow);
    increment[28] = ones(up_events_q.msg_truncated);
    increment[29] = ones(up_events_q.msg_out);
    increment[30] = INCREMENT_W'(lt_events_q.retrain);
    increment[31] = INCREMENT_W'(lt_events_q.degrade);
    increment[32] = INCREMENT_W'(lt_events_q.link_down);
    increment[33] = INCREMENT_W'(lt_events_q.train_fail);
    increment[34] = INCREMENT_W'(lt_events_q.lock_loss);
    increment[35] = INCREMENT_W'(lt_events_q.partner_fresh);
  end

  // Saturating counters, an APB write or clear wins over an increment
  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    logic [32:0] sum;
    logic [31:0] counted;
    logic load;

    assign sum = {1'b0, counter_q[i]} + 33'(increment[i]);
    assign counted = sum[32] ? '1 : sum[31:0];
    assign load = write && counter_hit && (32'(counter_index) == i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[i] <= '0;
      end else if (clear_counters) begin
        counter_q[i] <= '0;
      end else if (load) begin
        counter_q[i] <= write_data;
      end else begin
        counter_q[i] <= counted;
      end
    end

    `CLL_ASSERT(counter_no_wrap_a, counted >= counter_q[i], clk_i, rst_ni)
  end

  // Error log
  logic log_event;
  logic log_dropped;

  cll_regs_log #(
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pk_events_i     (pk_events_q),
      .tx_events_i     (tx_events_q),
      .ro_events_i     (ro_events_q),
      .up_events_i     (up_events_q),
      .lt_events_i     (lt_events_q),
      .timestamp_i     (time_q[23:0]),
      .pop_i           (complete && pop_armed_q),
      .overflow_clear_i(write && (paddr_i == ADDR_LOG_STATUS) && pstrb_i[1] && pwdata_i[8]),
      .head_o          (log_head),
      .count_o         (log_count),
      .overflow_o      (log_overflow),
      .event_o         (log_event),
      .dropped_o       (log_dropped)
  );

  // Interrupt, a new event wins over a clear in the same cycle
  logic [IRQ_BITS-1:0] irq_raise;
  logic [IRQ_BITS-1:0] irq_clear;

  always_comb begin
    irq_raise = '0;
    irq_raise[IRQ_ERROR] = log_event;
    irq_raise[IRQ_LOG_OVERFLOW] = log_dropped;
    irq_raise[IRQ_LINK_DOWN] = lt_events_q.link_down;
    irq_raise[IRQ_RETRAIN] = lt_events_q.retrain;
    irq_raise[IRQ_DEGRADE] = lt_events_q.degrade;
    irq_raise[IRQ_PARTNER_FRESH] = lt_events_q.partner_fresh;
    irq_raise[IRQ_LINK_UP] = (status_q.state == LT_ACTIVE) && !active_q;
    irq_clear = '0;
    if (write && (paddr_i == ADDR_IRQ_STATUS)) begin
      irq_clear = pwdata_i[IRQ_BITS-1:0] & {IRQ_BITS{pstrb_i[0]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_raise;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // APB protocol
  `CLL_ASSERT(apb_access_after_setup_a, !(psel_i && penable_i) || $past(psel_i), clk_i, rst_ni)
  `CLL_ASSERT(apb_setup_then_access_a, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_ni)
  `CLL_ASSERT(apb_stable_a, psel_i && !(penable_i && pready_o) |=> $stable(paddr_i) && $stable
                            (pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i), clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(irq_known_a, irq_o, clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(pready_known_a, pready_o, clk_i, rst_ni)

endmodule
