// ============================================================================
// pk_aln_chk.sv : alignment unit assertions
// ============================================================================

module pk_aln_chk (
    input logic          clk,
    input logic          rst_n,

    // Ports
    input logic          cod_tx_valid,
    input logic          pat_tx_valid,
    input logic          seq_iss_valid,
    input logic [2:0]    seq_iss_op,
    input logic          dram_cmd_valid,
    input logic [2:0]    dram_cmd_op,
    input logic [3:0]    cfg_cmd_delay,
    input logic [4:0]    cfg_rl,
    input logic [3:0]    cfg_wl,
    input logic [3:0]    cfg_wcrcl,
    input logic [125:0]  upd_rx_pos,
    input logic [63:0]   upd_tx_dly,
    input logic [5:0]    upd_gate,
    input logic          aln_rx_valid,
    input logic [1:0]    aln_rx_tag,
    input logic          aln_tag_err,
    input logic [17:0]   aln_busy,
    input logic [17:0]   aln_pin_busy,
    input logic          afe_tx_en,

    // TX delay stage
    input logic          mux_valid_s1,
    input logic [63:0]   mux_dly_s1,
    input logic [15:0]   spill_on_s2,
    input logic [63:0]   spill_dly_s2,
    input logic          tx_active,

    // Gate line and busy counters
    input logic [185:0]  tag_q,
    input logic [91:0]   err_q,
    input logic          rd_pending,
    input logic          wcrc_pending,
    input logic [5:0]    rd_left_q,
    input logic [4:0]    crc_left_q,
    input logic [4:0]    tx_left_q,

    // Position at the window
    input logic [125:0]  rx_pos_s0
);

`include "pk_defs.vh"

  localparam integer RXL   = PK_RX_LANES;
  localparam integer DQL   = PK_DQ_LANES;
  localparam integer PW    = PK_POS_W;
  localparam integer DW    = PK_DLY_W;
  localparam integer SLOTS = 2 * ((1 << 4) - 1) + (1 << PK_GATE_W) - 1;
  localparam integer CNT_W = 8;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The gate-in-flight and position-clock tests break the gate and position
  // hold rules on purpose.
  bit gate_rule_off;
  bit pos_rule_off;

  initial gate_rule_off = $test$plusargs("aln_gate_in_flight");
  initial pos_rule_off = $test$plusargs("aln_pos_in_flight");

  // ==========================================================================
  // Decoded commands and frames
  // ==========================================================================
  logic iss_rd;
  logic iss_wr;
  logic iss_tx;
  logic port_rd;
  logic port_wr;
  logic frame_rd;
  logic frame_wcrc;

  assign iss_rd     = seq_iss_valid && (seq_iss_op == PK_OP_RD || seq_iss_op == PK_OP_RDTR);
  assign iss_wr     = seq_iss_valid && (seq_iss_op == PK_OP_WR);
  assign iss_tx     = seq_iss_valid && (seq_iss_op == PK_OP_WR || seq_iss_op == PK_OP_WRTR);
  assign port_rd    = dram_cmd_valid && (dram_cmd_op == PK_OP_RD || dram_cmd_op == PK_OP_RDTR);
  assign port_wr    = dram_cmd_valid && (dram_cmd_op == PK_OP_WR);
  assign frame_rd   = aln_rx_valid && (aln_rx_tag == PK_TAG_DATA || aln_rx_tag == PK_TAG_TRAIN);
  assign frame_wcrc = aln_rx_valid && (aln_rx_tag == PK_TAG_WCRC || aln_tag_err);

  // ==========================================================================
  // Reads issued and not yet at the port or past the pins
  // ==========================================================================
  // Each counter holds the clocks left for the youngest read, loaded in its
  // issue clock. The pin end is the clock after its pin interval.
  logic [4:0] rd_to_port;
  logic [6:0] rd_to_pins;
  logic [4:0] rd_to_port_dec;
  logic [6:0] rd_to_pins_dec;
  logic [6:0] rd_pins_span;

  assign rd_to_port_dec = (rd_to_port == '0) ? '0 : rd_to_port - 5'd1;
  assign rd_to_pins_dec = (rd_to_pins == '0) ? '0 : rd_to_pins - 7'd1;
  assign rd_pins_span   = 7'(cfg_cmd_delay) + 7'(cfg_rl) + 7'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_to_port <= '0;
      rd_to_pins <= '0;
    end else if (iss_rd) begin
      rd_to_port <= (5'(cfg_cmd_delay) > rd_to_port_dec) ? 5'(cfg_cmd_delay) : rd_to_port_dec;
      rd_to_pins <= (rd_pins_span > rd_to_pins_dec) ? rd_pins_span : rd_to_pins_dec;
    end else begin
      rd_to_port <= rd_to_port_dec;
      rd_to_pins <= rd_to_pins_dec;
    end
  end

  // A WR's returned CRC is sampled up to clock c + WL + WCRCL + 1, the pin
  // end of its count
  logic [4:0] wr_to_port;
  logic [4:0] wr_to_port_dec;
  logic [6:0] crc_to_pins;
  logic [6:0] crc_to_pins_dec;
  logic [6:0] crc_pins_span;

  assign wr_to_port_dec  = (wr_to_port == '0) ? '0 : wr_to_port - 5'd1;
  assign crc_to_pins_dec = (crc_to_pins == '0) ? '0 : crc_to_pins - 7'd1;
  assign crc_pins_span   = 7'(cfg_cmd_delay) + 7'(cfg_wl) + 7'(cfg_wcrcl) + 7'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_to_port  <= '0;
      crc_to_pins <= '0;
    end else if (iss_wr) begin
      wr_to_port  <= (5'(cfg_cmd_delay) > wr_to_port_dec) ? 5'(cfg_cmd_delay) : wr_to_port_dec;
      crc_to_pins <= (crc_pins_span > crc_to_pins_dec) ? crc_pins_span : crc_to_pins_dec;
    end else begin
      wr_to_port  <= wr_to_port_dec;
      crc_to_pins <= crc_to_pins_dec;
    end
  end

  // ==========================================================================
  // Bursts in flight by kind
  // ==========================================================================
  logic rd_busy;
  logic rd_unframed;
  logic wr_busy;
  logic tx_busy;

  assign rd_busy     = rd_left_q != '0 || rd_pending;
  assign rd_unframed = rd_to_port != '0 || rd_pending;
  assign wr_busy     = crc_left_q != '0 || wcrc_pending;
  assign tx_busy     = tx_left_q != '0 || tx_active;

  // ==========================================================================
  // Per-lane conditions
  // ==========================================================================
  logic [DQL-1:0] overlap;
  logic [RXL-1:0] pos_over;

  always_comb begin
    for (int l = 0; l < DQL; l++) begin
      overlap[l] = mux_valid_s1 && spill_on_s2[l] && (mux_dly_s1[l*DW+:DW] < spill_dly_s2[l*DW+:DW]);
    end
    for (int l = 0; l < RXL; l++) begin
      pos_over[l] = (32'(upd_rx_pos[l*PW+:PW]) > PK_POS_MAX);
    end
  end

  // ==========================================================================
  // Gate line contents
  // ==========================================================================
  logic [SLOTS-1:0] line_rd;
  logic [SLOTS-1:0] line_wcrc;
  logic [SLOTS-1:0] err_line;

  // The deepest slot has no error flop
  assign err_line = {1'b0, err_q};

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      line_rd[s]   = (tag_q[s*2+:2] == PK_TAG_DATA) || (tag_q[s*2+:2] == PK_TAG_TRAIN);
      line_wcrc[s] = (tag_q[s*2+:2] == PK_TAG_WCRC) || err_line[s];
    end
  end

  // Commands that reached the port and have not been framed yet
  logic [CNT_W-1:0] rd_owed;
  logic [CNT_W-1:0] wcrc_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_owed   <= '0;
      wcrc_owed <= '0;
    end else begin
      rd_owed   <= rd_owed + CNT_W'(port_rd) - CNT_W'(frame_rd);
      wcrc_owed <= wcrc_owed + CNT_W'(port_wr) - CNT_W'(frame_wcrc);
    end
  end

  // ==========================================================================
  // TX path
  // ==========================================================================
  // One burst source a clock
  a_tx_one_source: assert property (!(cod_tx_valid && pat_tx_valid));

  // A burst never lands on the spill of the burst before it
  a_tx_no_overlap: assert property (overlap == '0);

  // A symbol delay changes only two clocks after a clock with no TX burst in
  // flight, as the settings store holds it. A burst issued in the clock
  // before may see the change, and takes the new delay for all its symbols.
  for (genvar l = 0; l < DQL; l++) begin : g_dly
    a_tx_dly_idle: assert property ($changed(upd_tx_dly[l*DW+:DW]) |-> !$past(tx_busy, 2));
  end

  // ==========================================================================
  // RX framing
  // ==========================================================================
  // Positions stay in range and change only with no frame of the lane in
  // flight. EDC lanes also carry write CRCs.
  a_pos_range: assert property (pos_over == '0);

  // The window takes the position driven three clocks before, which goes
  // with the word on afe_rx_sym two clocks after it
  logic [1:0] warm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm_q <= '0;
    else if (warm_q != 2'd3) warm_q <= warm_q + 2'd1;
  end

  a_pos_window: assert property (warm_q == 2'd3 |-> rx_pos_s0 == $past(upd_rx_pos, 3));

  // A position never changes from clock i + 3 of a burst up to its
  // position clock f - 5 or the end of its pin interval, whichever is later
  logic pos_any;
  logic pos_edc;

  assign pos_any = $changed(upd_rx_pos);
  assign pos_edc = $changed(upd_rx_pos[RXL*PW-1:DQL*PW]);

  a_pos_rd_pins: assert property (
      disable iff (!rst_n || pos_rule_off)
      pos_any |-> !($past(rd_to_pins, 2) > 7'd2)
  );

  a_pos_crc_pins: assert property (
      disable iff (!rst_n || pos_rule_off)
      pos_edc |-> !($past(crc_to_pins, 2) > 7'd2)
  );

  longint now_q;
  longint pos_any_old;
  longint pos_edc_old;
  logic [4:0] pos_any_d;
  logic [4:0] pos_edc_d;
  longint rd_issue[$];
  longint wr_issue[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q       <= 0;
      pos_any_old <= -1000;
      pos_edc_old <= -1000;
      pos_any_d   <= '0;
      pos_edc_d   <= '0;
      rd_issue.delete();
      wr_issue.delete();
    end else begin
      now_q     <= now_q + 1;
      pos_any_d <= {pos_any_d[3:0], pos_any};
      pos_edc_d <= {pos_edc_d[3:0], pos_edc};
      if (pos_any_d[4]) pos_any_old <= now_q - 5;
      if (pos_edc_d[4]) pos_edc_old <= now_q - 5;

      if (frame_rd && rd_issue.size() != 0) void'(rd_issue.pop_front());
      if (frame_wcrc && wr_issue.size() != 0) void'(wr_issue.pop_front());
      if (iss_rd) rd_issue.push_back(now_q);
      if (iss_wr) wr_issue.push_back(now_q);
    end
  end

  // Last position change up to clock f - 5, seen in the frame clock f
  longint pos_any_last;
  longint pos_edc_last;

  assign pos_any_last = pos_any_d[4] ? now_q - 5 : pos_any_old;
  assign pos_edc_last = pos_edc_d[4] ? now_q - 5 : pos_edc_old;

  a_pos_rd_frame: assert property (
      disable iff (!rst_n || pos_rule_off)
      frame_rd && rd_issue.size() != 0 |-> pos_any_last < rd_issue[0] + 3
  );

  a_pos_crc_frame: assert property (
      disable iff (!rst_n || pos_rule_off)
      frame_wcrc && wr_issue.size() != 0 |-> pos_edc_last < wr_issue[0] + 3
  );

  // The gate changes only with no read or write CRC still to be framed
  a_gate_idle: assert property (
      disable iff (!rst_n || gate_rule_off)
      $changed(upd_gate) |-> !$past(rd_unframed || wr_busy)
  );

  // The error flag marks a read frame only
  a_err_on_read: assert property (aln_tag_err |-> frame_rd);

  // ==========================================================================
  // Busy bits
  // ==========================================================================
  // Set in the clock after the issue clock
  a_iss_rd_busy: assert property (iss_rd |=> (&aln_busy));

  a_iss_tx_busy: assert property (iss_tx |=> (&aln_busy[DQL-1:0]));

  a_iss_wr_busy: assert property (iss_wr |=> (&aln_busy[RXL-1:DQL]));

  // Held while a burst of the kind is in flight
  a_rx_busy: assert property (rd_busy |-> (&aln_busy));

  // A read holds every lane up to the clock after its pin interval,
  // whatever the gate
  a_rd_pins_busy: assert property (rd_to_pins != '0 |-> (&aln_busy));

  a_edc_busy: assert property (wr_busy |-> (&aln_busy[RXL-1:DQL]));

  a_tx_busy: assert property (tx_busy |-> (&aln_busy[DQL-1:0]));

  // Pin busy bits, set in the clock after the issue clock and held up to
  // two clocks before the end of the pin interval or the position clock
  a_iss_rd_pin: assert property (iss_rd |=> (&aln_pin_busy));

  a_iss_tx_pin: assert property (iss_tx |=> (&aln_pin_busy[DQL-1:0]));

  a_iss_wr_pin: assert property (iss_wr |=> (&aln_pin_busy[RXL-1:DQL]));

  a_rd_pins_pin: assert property (rd_to_pins > 7'd2 |-> (&aln_pin_busy));

  a_crc_pins_pin: assert property (crc_to_pins > 7'd2 |-> (&aln_pin_busy[RXL-1:DQL]));

  a_rd_frame_pin: assert property (line_rd[SLOTS-1:7] != '0 |-> (&aln_pin_busy));

  a_wcrc_frame_pin: assert property (line_wcrc[SLOTS-1:7] != '0 |-> (&aln_pin_busy[RXL-1:DQL]));

  a_tx_pin: assert property (tx_busy |-> (&aln_pin_busy[DQL-1:0]));

  // None is held later
  logic rd_pin_due;
  logic crc_pin_due;

  assign rd_pin_due  = rd_to_pins > 7'd2 || line_rd[SLOTS-1:7] != '0;
  assign crc_pin_due = crc_to_pins > 7'd2 || line_wcrc[SLOTS-1:7] != '0;

  a_dq_pin_cause: assert property ((|aln_pin_busy[DQL-1:0]) |-> rd_pin_due || tx_busy);

  a_edc_pin_cause: assert property ((|aln_pin_busy[RXL-1:DQL]) |-> rd_pin_due || crc_pin_due);

  // Every lane held for the codes is busy too, so an engine that waits for
  // a lane to be idle finds its probe at the AFE two clocks after its write
  a_pin_in_busy: assert property ((aln_pin_busy & ~aln_busy) == '0);

  // ==========================================================================
  // Gate line bookkeeping
  // ==========================================================================
  // A port command was issued no more than the command delay before
  a_port_rd_issued: assert property (port_rd |-> rd_to_port != '0);

  a_port_wr_issued: assert property (port_wr |-> wr_to_port != '0);

  // Pattern bursts belong to a WRTR issued by the slice. Codec bursts are
  // not checked here, because the controller may break its write timing.
  a_pat_issued: assert property (pat_tx_valid |-> tx_left_q != '0);

  // No frame is lost or duplicated
  a_rd_conserved: assert property (rd_owed == CNT_W'($countones(line_rd)));

  a_wcrc_conserved: assert property (wcrc_owed == CNT_W'($countones(line_wcrc)));

  // Frames still in the line keep their lanes busy
  a_rd_busy: assert property (line_rd != '0 |-> rd_pending && (&aln_busy));

  a_wcrc_busy: assert property (line_wcrc != '0 |-> wcrc_pending && (&aln_busy[RXL-1:DQL]));

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Both clocks in reset are sampled, because $past has no history at the
  // first clock, and a reset that is already low when the simulation starts
  // acts only at the first edge.
  a_reset_quiet: assert property (
      disable iff (1'b0)
      !rst_n ##1 !rst_n |->
      !aln_rx_valid && !aln_tag_err && !afe_tx_en && aln_busy == '0 && aln_pin_busy == '0
  );

endmodule

bind pk_aln pk_aln_chk u_pk_aln_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cod_tx_valid  (cod_tx_valid),
    .pat_tx_valid  (pat_tx_valid),
    .seq_iss_valid (seq_iss_valid),
    .seq_iss_op    (seq_iss_op),
    .dram_cmd_valid(dram_cmd_valid),
    .dram_cmd_op   (dram_cmd_op),
    .cfg_cmd_delay (cfg_cmd_delay),
    .cfg_rl        (cfg_rl),
    .cfg_wl        (cfg_wl),
    .cfg_wcrcl     (cfg_wcrcl),
    .upd_rx_pos    (upd_rx_pos),
    .upd_tx_dly    (upd_tx_dly),
    .upd_gate      (upd_gate),
    .aln_rx_valid  (aln_rx_valid),
    .aln_rx_tag    (aln_rx_tag),
    .aln_tag_err   (aln_tag_err),
    .aln_busy      (aln_busy),
    .aln_pin_busy  (aln_pin_busy),
    .afe_tx_en     (afe_tx_en),
    .mux_valid_s1  (u_tx.mux_valid_s1),
    .mux_dly_s1    (u_tx.mux_dly_s1),
    .spill_on_s2   (u_tx.spill_on_s2),
    .spill_dly_s2  (u_tx.spill_dly_s2),
    .tx_active     (tx_active),
    .tag_q         (u_gate.tag_q),
    .err_q         (u_gate.err_q),
    .rd_pending    (rd_pending),
    .wcrc_pending  (wcrc_pending),
    .rd_left_q     (u_busy.rd_left_q),
    .crc_left_q    (u_busy.crc_left_q),
    .tx_left_q     (u_busy.tx_left_q),
    .rx_pos_s0     (u_rx.pos_s0)
);
