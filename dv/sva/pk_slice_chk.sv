// ============================================================================
// pk_slice_chk.sv : port-level protocol checker bound to pk_slice
// ============================================================================

module pk_slice_chk (
    input logic         pk_clk,
    input logic         pk_rst_n,
    input logic         dfi_cmd_valid,
    input logic [  2:0] dfi_cmd_op,
    input logic [ 31:0] dfi_cmd_addr,
    input logic         dfi_wrdata_en,
    input logic         dfi_rddata_en,
    input logic         dfi_rddata_valid,
    input logic         dfi_rddata_err,
    input logic         dfi_phyupd_req,
    input logic [  1:0] dfi_phyupd_type,
    input logic         dfi_phyupd_ack,
    input logic         dfi_init_complete,
    input logic         dram_cmd_valid,
    input logic [  2:0] dram_cmd_op,
    input logic [ 31:0] dram_cmd_addr,
    input logic         afe_tx_en,
    input logic [107:0] afe_rx_pi,
    input logic [ 95:0] afe_tx_pi,
    input logic [125:0] afe_thr_upper,
    input logic [125:0] afe_thr_lower,
    input logic [ 17:0] afe_term_en,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 15:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [ 31:0] prdata,
    input logic         pready,
    input logic         pslverr
);

  localparam logic [2:0] OP_NOP = 3'd0;
  localparam logic [2:0] OP_RD = 3'd1;
  localparam logic [2:0] OP_WR = 3'd2;
  localparam logic [2:0] OP_REF = 3'd3;

  // Rules that bind the controller are switched off by tests that break
  // them on purpose, to see the slice flag the violation.
  bit ctrl_rules_on;
  initial ctrl_rules_on = !$test$plusargs("pk_chk_ctrl_off");

  // ==========================================================================
  // Reset tracking
  // ==========================================================================
  // The slice leaves reset on the second rising edge after pk_rst_n rises.
  logic [1:0] rst_sync;
  always_ff @(posedge pk_clk or negedge pk_rst_n) begin
    if (!pk_rst_n) rst_sync <= 2'b00;
    else rst_sync <= {rst_sync[0], 1'b1};
  end
  wire  in_reset = !rst_sync[1];

  // Checks start once a reset has been seen. Every test begins with a reset
  // before its first clock edge, so the flag needs no initial value.
  logic seen_reset;
  always_ff @(posedge pk_clk or negedge pk_rst_n) begin
    if (!pk_rst_n) seen_reset <= 1'b1;
  end
  wire         run = seen_reset && !in_reset;

  // ==========================================================================
  // Register values snooped from APB writes
  // ==========================================================================
  logic [ 3:0] cmd_delay;
  logic [ 3:0] wl;
  logic [15:0] resp_timeout;
  logic [ 7:0] win_deadline;
  logic [ 3:0] ack_latency;
  logic [ 3:0] timing_quiet;

  wire         apb_write = psel && penable && pwrite && pready;

  // A zero in these fields acts as one
  wire  [15:0] resp_clocks = (resp_timeout == 16'd0) ? 16'd1 : resp_timeout;
  wire  [ 7:0] deadline_clocks = (win_deadline == 8'd0) ? 8'd1 : win_deadline;
  wire  [ 3:0] quiet_clocks = (ack_latency == 4'd0) ? 4'd1 : ack_latency;

  always_ff @(posedge pk_clk or negedge pk_rst_n) begin
    if (!pk_rst_n) begin
      cmd_delay    <= 4'd4;
      wl           <= 4'd2;
      resp_timeout <= 16'd256;
      win_deadline <= 8'd64;
      ack_latency  <= 4'd4;
      timing_quiet <= 4'd0;
    end else begin
      if (timing_quiet != 0) timing_quiet <= timing_quiet - 4'd1;
      if (apb_write && paddr == 16'h0020) begin
        cmd_delay    <= pwdata[3:0];
        wl           <= pwdata[15:12];
        timing_quiet <= 4'd10;
      end
      if (apb_write && paddr == 16'h0028) begin
        resp_timeout <= pwdata[15:0];
        win_deadline <= pwdata[23:16];
        ack_latency  <= pwdata[27:24];
      end
    end
  end

  // ==========================================================================
  // Reset state of the outputs
  // ==========================================================================
  logic [107:0] rx_pi_reset;
  logic [ 95:0] tx_pi_reset;
  logic [125:0] thu_reset;
  logic [125:0] thl_reset;
  always_comb begin
    for (int l = 0; l < 18; l++) begin
      rx_pi_reset[6*l+:6] = 6'd0;
      thu_reset[7*l+:7]   = 7'd88;
      thl_reset[7*l+:7]   = 7'd40;
    end
    for (int l = 0; l < 16; l++) tx_pi_reset[6*l+:6] = 6'd0;
  end

  // Flops that start at a random value reach their reset state at the first
  // edge in reset, so the outputs are checked from the second. The testbench
  // advances time by one unit on every clock edge.
  longint reset_time;
  always_ff @(negedge pk_rst_n) reset_time <= $time;
  wire reset_settled = !pk_rst_n && ($time - reset_time) >= 64'd3;

  always_ff @(posedge pk_clk) begin
    if (reset_settled) begin
      assert (!pready && !dfi_init_complete && !dfi_phyupd_req && !dfi_rddata_valid
              && !dram_cmd_valid && !afe_tx_en)
      else
        $error(
            "pk_slice_chk: output high in reset (pready %b init %b req %b valid %b cmd %b tx_en %b)",
            pready,
            dfi_init_complete,
            dfi_phyupd_req,
            dfi_rddata_valid,
            dram_cmd_valid,
            afe_tx_en
        );
      assert (afe_rx_pi == rx_pi_reset && afe_tx_pi == tx_pi_reset &&
              afe_thr_upper == thu_reset && afe_thr_lower == thl_reset &&
              afe_term_en == 18'h3FFFF)
      else $error("pk_slice_chk: AFE control not at reset settings in reset");
    end
  end

  // ==========================================================================
  // APB
  // ==========================================================================
  // Every access completes in its first access clock.
  property p_apb_no_wait;
    @(posedge pk_clk) disable iff (!run) psel && penable |-> pready;
  endproperty
  a_apb_no_wait :
  assert property (p_apb_no_wait)
  else $error("pk_slice_chk: APB access without pready");

  property p_apb_err_with_ready;
    @(posedge pk_clk) disable iff (!run) pslverr |-> psel && penable && pready;
  endproperty
  a_apb_err_with_ready :
  assert property (p_apb_err_with_ready)
  else $error("pk_slice_chk: pslverr outside an access phase");

  property p_apb_setup_then_access;
    @(posedge pk_clk) disable iff (!run) psel && !penable |=> psel && penable;
  endproperty
  a_apb_setup_then_access :
  assert property (p_apb_setup_then_access)
  else $error("pk_slice_chk: APB setup phase not followed by an access phase");

  property p_apb_stable;
    @(posedge pk_clk) disable iff (!run) psel && !penable |=> $stable(
        paddr
    ) && $stable(
        pwrite
    ) && $stable(
        pwdata
    );
  endproperty
  a_apb_stable :
  assert property (p_apb_stable)
  else $error("pk_slice_chk: APB address or data changed in the access phase");

  property p_apb_error_reads_zero;
    @(posedge pk_clk) disable iff (!run) psel && penable && !pwrite && pslverr |-> prdata == 0;
  endproperty
  a_apb_error_reads_zero :
  assert property (p_apb_error_reads_zero)
  else $error("pk_slice_chk: failed APB read returned data");

  // ==========================================================================
  // Command port delay
  // ==========================================================================
  // Every controller command passes the DFI input register and appears
  // unchanged CMD_DELAY + 1 clocks later. The delay line covers the longest
  // setting, and a TIMING write pauses the check until the line has refilled.
  logic [ 8:0] line_valid;
  logic [ 2:0] line_op                                                                     [9];
  logic [31:0] line_addr                                                                   [9];
  wire         dfi_cmd_taken = dfi_cmd_valid && dfi_cmd_op != OP_NOP && dfi_cmd_op != 3'd7;

  always_ff @(posedge pk_clk or negedge pk_rst_n) begin
    if (!pk_rst_n) begin
      line_valid <= '0;
    end else begin
      line_valid   <= {line_valid[7:0], dfi_cmd_taken && !in_reset};
      line_op[0]   <= dfi_cmd_op;
      line_addr[0] <= dfi_cmd_addr;
      for (int i = 1; i < 9; i++) begin
        line_op[i]   <= line_op[i-1];
        line_addr[i] <= line_addr[i-1];
      end
    end
  end

  wire [3:0] tap = cmd_delay;

  always_ff @(posedge pk_clk) begin
    if (run && timing_quiet == 0 && cmd_delay >= 4'd1 && cmd_delay <= 4'd8 && line_valid[tap]) begin
      assert (dram_cmd_valid && dram_cmd_op == line_op[tap] && dram_cmd_addr == line_addr[tap])
      else
        $error(
            "pk_slice_chk: controller command %0d not on the DRAM port CMD_DELAY + 1 = %0d clocks later",
            line_op[tap],
            cmd_delay + 4'd1
        );
    end
  end

  // ==========================================================================
  // Controller rules
  // ==========================================================================
  logic        owned_by_gap;
  logic [15:0] gap_left;
  logic [15:0] trfc;

  always_ff @(posedge pk_clk or negedge pk_rst_n) begin
    if (!pk_rst_n) begin
      trfc     <= 16'd160;
      gap_left <= 16'd0;
    end else begin
      if (apb_write && paddr == 16'h0024) trfc <= pwdata[31:16];
      if (dfi_cmd_taken && dfi_cmd_op == OP_REF && dfi_init_complete) gap_left <= trfc - 16'd1;
      else if (gap_left != 0) gap_left <= gap_left - 16'd1;
    end
  end
  assign owned_by_gap = gap_left != 0;

  property p_rddata_en_with_rd;
    @(posedge pk_clk) disable iff (!run || !ctrl_rules_on)
      dfi_rddata_en == (dfi_cmd_taken && dfi_cmd_op == OP_RD);
  endproperty
  a_rddata_en_with_rd :
  assert property (p_rddata_en_with_rd)
  else $error("pk_slice_chk: dfi_rddata_en not exactly with RD");

  property p_no_cmd_when_owned;
    @(posedge pk_clk) disable iff (!run || !ctrl_rules_on)
      dfi_cmd_taken |-> dfi_init_complete && !dfi_phyupd_ack && !owned_by_gap;
  endproperty
  a_no_cmd_when_owned :
  assert property (p_no_cmd_when_owned)
  else $error("pk_slice_chk: controller command while the slice owns the bus");

  // dfi_wrdata_en exactly tWRLAT after each WR, tracked by a shift register
  logic [15:0] wr_line;
  wire  [ 4:0] wrlat = {1'b0, cmd_delay} + {1'b0, wl} - 5'd5;
  always_ff @(posedge pk_clk or negedge pk_rst_n) begin
    if (!pk_rst_n) wr_line <= '0;
    else wr_line <= {wr_line[14:0], dfi_cmd_taken && dfi_cmd_op == OP_WR};
  end
  wire wr_due = (wrlat == 0) ? (dfi_cmd_taken && dfi_cmd_op == OP_WR) : wr_line[wrlat-1];

  always_ff @(posedge pk_clk) begin
    if (run && ctrl_rules_on && timing_quiet == 0 && !wrlat[4]) begin
      assert (dfi_wrdata_en == wr_due)
      else $error("pk_slice_chk: dfi_wrdata_en not exactly tWRLAT=%0d after WR", wrlat);
    end
  end

  // ==========================================================================
  // PHY-update handshake
  // ==========================================================================
  logic        req_q;
  logic        granted;
  logic [15:0] req_age;
  logic [15:0] since_grant;
  logic [15:0] since_fall;
  logic [ 4:0] ack_low_run;

  wire         grant = dfi_phyupd_req && dfi_phyupd_ack;
  wire         first_grant = grant && (!req_q || !granted);

  always_ff @(posedge pk_clk or negedge pk_rst_n) begin
    if (!pk_rst_n) begin
      req_q       <= 1'b0;
      granted     <= 1'b0;
      req_age     <= '0;
      since_grant <= '0;
      since_fall  <= 16'hFFFF;
      ack_low_run <= 5'd31;
    end else begin
      req_q <= dfi_phyupd_req;
      if (dfi_phyupd_req && !req_q) begin
        req_age <= 16'd1;
        granted <= grant;
      end else if (dfi_phyupd_req) begin
        if (req_age != 16'hFFFF) req_age <= req_age + 16'd1;
        if (grant) granted <= 1'b1;
      end
      if (first_grant) since_grant <= 16'd1;
      else if (since_grant != 0 && since_grant != 16'hFFFF) since_grant <= since_grant + 16'd1;
      if (!dfi_phyupd_req && req_q) since_fall <= 16'd1;
      else if (since_fall != 16'hFFFF) since_fall <= since_fall + 16'd1;
      if (dfi_phyupd_ack) ack_low_run <= 5'd0;
      else if (ack_low_run != 5'd31) ack_low_run <= ack_low_run + 5'd1;
    end
  end

  property p_type_stable;
    @(posedge pk_clk) disable iff (!run) dfi_phyupd_req && req_q |-> $stable(
        dfi_phyupd_type
    );
  endproperty
  a_type_stable :
  assert property (p_type_stable)
  else $error("pk_slice_chk: dfi_phyupd_type changed while the request is high");

  property p_type_legal;
    @(posedge pk_clk) disable iff (!run) dfi_phyupd_req |-> dfi_phyupd_type != 2'd3;
  endproperty
  a_type_legal :
  assert property (p_type_legal)
  else $error("pk_slice_chk: reserved dfi_phyupd_type");

  // A new request waits for ACK_LATENCY clocks of low acknowledge.
  property p_quiet_before_request;
    @(posedge pk_clk) disable iff (!run)
      dfi_phyupd_req && !req_q |-> ack_low_run >= {1'b0, quiet_clocks};
  endproperty
  a_quiet_before_request :
  assert property (p_quiet_before_request)
  else $error("pk_slice_chk: request raised before the acknowledge was quiet for ACK_LATENCY");

  // An ungranted request is withdrawn at the response timeout.
  property p_withdraw_at_timeout;
    @(posedge pk_clk) disable iff (!run)
      dfi_phyupd_req && req_q && !granted |-> req_age <= resp_clocks + 16'd1;
  endproperty
  a_withdraw_at_timeout :
  assert property (p_withdraw_at_timeout)
  else $error("pk_slice_chk: request held past RESP_TIMEOUT without a grant");

  // A granted tracking window ends within its deadline and a short release.
  property p_tracking_window_ends;
    @(posedge pk_clk) disable iff (!run)
      dfi_phyupd_req && req_q && granted && dfi_phyupd_type == 2'd0 |->
        since_grant <= {8'd0, deadline_clocks} + 16'd16;
  endproperty
  a_tracking_window_ends :
  assert property (p_tracking_window_ends)
  else $error("pk_slice_chk: tracking window open past WIN_DEADLINE");

  // The controller releases within ACK_LATENCY after the request falls.
  property p_ack_released;
    @(posedge pk_clk) disable iff (!run || !ctrl_rules_on)
      dfi_phyupd_ack && !dfi_phyupd_req && !req_q |-> since_fall < {12'd0, quiet_clocks};
  endproperty
  a_ack_released :
  assert property (p_ack_released)
  else $error("pk_slice_chk: acknowledge held past ACK_LATENCY after the request fell");

  // ==========================================================================
  // Threshold codes in refresh gaps
  // ==========================================================================
  // A tracker probe lies at most half a 128-code eye from live, so a probe
  // wrapped past either end of the DAC range shows on the port as a jump of
  // more than 64 codes. A rollback may return to the code before the last
  // tracking swap, which is kept here.
  logic [125:0] thu_q;
  logic [125:0] thl_q;
  logic [125:0] thu_prev;
  logic [125:0] thl_prev;

  wire          swap_window = dfi_phyupd_req && dfi_phyupd_type == 2'd0 && (granted || grant);
  wire          gap_checked = run && dfi_init_complete && owned_by_gap &&
                              !(dfi_phyupd_req && dfi_phyupd_type != 2'd0);

  always_ff @(posedge pk_clk or negedge pk_rst_n) begin
    if (!pk_rst_n) begin
      thu_q    <= thu_reset;
      thl_q    <= thl_reset;
      thu_prev <= thu_reset;
      thl_prev <= thl_reset;
    end else begin
      thu_q <= afe_thr_upper;
      thl_q <= afe_thr_lower;
      for (int l = 0; l < 18; l++) begin
        if (swap_window && afe_thr_upper[7*l+:7] != thu_q[7*l+:7])
          thu_prev[7*l+:7] <= thu_q[7*l+:7];
        if (swap_window && afe_thr_lower[7*l+:7] != thl_q[7*l+:7])
          thl_prev[7*l+:7] <= thl_q[7*l+:7];
      end
    end
  end

  function automatic logic code_near(input logic [6:0] code, input logic [6:0] last);
    return (code > last ? code - last : last - code) <= 7'd64;
  endfunction

  always_ff @(posedge pk_clk) begin
    if (gap_checked) begin
      for (int l = 0; l < 18; l++) begin
        assert (code_near(afe_thr_upper[7*l+:7], thu_q[7*l+:7]) ||
                afe_thr_upper[7*l+:7] == thu_prev[7*l+:7])
        else
          $error(
              "pk_slice_chk: lane %0d upper threshold jumped from %0d to %0d in a refresh gap",
              l,
              thu_q[7*l+:7],
              afe_thr_upper[7*l+:7]
          );
        assert (code_near(afe_thr_lower[7*l+:7], thl_q[7*l+:7]) ||
                afe_thr_lower[7*l+:7] == thl_prev[7*l+:7])
        else
          $error(
              "pk_slice_chk: lane %0d lower threshold jumped from %0d to %0d in a refresh gap",
              l,
              thl_q[7*l+:7],
              afe_thr_lower[7*l+:7]
          );
      end
    end
  end

  // ==========================================================================
  // Read data and init
  // ==========================================================================
  property p_err_with_valid;
    @(posedge pk_clk) disable iff (!run) dfi_rddata_err |-> dfi_rddata_valid;
  endproperty
  a_err_with_valid :
  assert property (p_err_with_valid)
  else $error("pk_slice_chk: dfi_rddata_err without dfi_rddata_valid");

  property p_no_dfi_read_before_init;
    @(posedge pk_clk) disable iff (!run || !ctrl_rules_on) dfi_rddata_valid |-> dfi_init_complete;
  endproperty
  a_no_dfi_read_before_init :
  assert property (p_no_dfi_read_before_init)
  else $error("pk_slice_chk: read data returned before dfi_init_complete");

endmodule

bind pk_slice pk_slice_chk u_pk_slice_chk (
    .pk_clk           (pk_clk),
    .pk_rst_n         (pk_rst_n),
    .dfi_cmd_valid    (dfi_cmd_valid),
    .dfi_cmd_op       (dfi_cmd_op),
    .dfi_cmd_addr     (dfi_cmd_addr),
    .dfi_wrdata_en    (dfi_wrdata_en),
    .dfi_rddata_en    (dfi_rddata_en),
    .dfi_rddata_valid (dfi_rddata_valid),
    .dfi_rddata_err   (dfi_rddata_err),
    .dfi_phyupd_req   (dfi_phyupd_req),
    .dfi_phyupd_type  (dfi_phyupd_type),
    .dfi_phyupd_ack   (dfi_phyupd_ack),
    .dfi_init_complete(dfi_init_complete),
    .dram_cmd_valid   (dram_cmd_valid),
    .dram_cmd_op      (dram_cmd_op),
    .dram_cmd_addr    (dram_cmd_addr),
    .afe_tx_en        (afe_tx_en),
    .afe_rx_pi        (afe_rx_pi),
    .afe_tx_pi        (afe_tx_pi),
    .afe_thr_upper    (afe_thr_upper),
    .afe_thr_lower    (afe_thr_lower),
    .afe_term_en      (afe_term_en),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr)
);
