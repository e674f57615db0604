// ============================================================================
// pk_aln.v : alignment, framing, TX symbol delay and busy bits
// ============================================================================

module pk_aln (
    input wire clk,
    input wire rst_n,

    // AFE symbols
    input  wire [1439:0] afe_rx_sym,
    output wire [1279:0] afe_tx_sym,
    output wire          afe_tx_en,

    // TX bursts
    input wire          cod_tx_valid,
    input wire [1279:0] cod_tx_sym,
    input wire          pat_tx_valid,
    input wire [1279:0] pat_tx_sym,

    // Command path
    input wire       seq_iss_valid,
    input wire [2:0] seq_iss_op,
    input wire       dram_cmd_valid,
    input wire [2:0] dram_cmd_op,

    // Configuration and live settings
    input wire [  3:0] cfg_cmd_delay,
    input wire [  4:0] cfg_rl,
    input wire [  3:0] cfg_wl,
    input wire [  3:0] cfg_wcrcl,
    input wire [125:0] upd_rx_pos,
    input wire [ 63:0] upd_tx_dly,
    input wire [  5:0] upd_gate,

    // Framed bursts and status
    output wire          aln_rx_valid,
    output wire [   1:0] aln_rx_tag,
    output wire [1439:0] aln_rx_sym,
    output wire [1439:0] aln_raw_sym,
    output wire [  17:0] aln_busy,
    output wire [  17:0] aln_pin_busy,
    output wire          aln_tag_err
);

  wire rd_pending;
  wire wcrc_pending;
  wire tx_active;
  wire rd_pos_hold;
  wire wcrc_pos_hold;

  // ==========================================================================
  // RX window and position select
  // ==========================================================================
  pk_aln_rx u_rx (
      .clk        (clk),
      .rst_n      (rst_n),
      .afe_rx_sym (afe_rx_sym),
      .upd_rx_pos (upd_rx_pos),
      .aln_rx_sym (aln_rx_sym),
      .aln_raw_sym(aln_raw_sym)
  );

  // ==========================================================================
  // Gate delay line
  // ==========================================================================
  pk_aln_gate u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .dram_cmd_valid(dram_cmd_valid),
      .dram_cmd_op   (dram_cmd_op),
      .cfg_rl        (cfg_rl),
      .cfg_wl        (cfg_wl),
      .cfg_wcrcl     (cfg_wcrcl),
      .upd_gate      (upd_gate),
      .aln_rx_valid  (aln_rx_valid),
      .aln_rx_tag    (aln_rx_tag),
      .aln_tag_err   (aln_tag_err),
      .rd_pending    (rd_pending),
      .wcrc_pending  (wcrc_pending),
      .rd_pos_hold   (rd_pos_hold),
      .wcrc_pos_hold (wcrc_pos_hold)
  );

  // ==========================================================================
  // TX pattern mux and symbol delay
  // ==========================================================================
  pk_aln_tx u_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .cod_tx_valid(cod_tx_valid),
      .cod_tx_sym  (cod_tx_sym),
      .pat_tx_valid(pat_tx_valid),
      .pat_tx_sym  (pat_tx_sym),
      .upd_tx_dly  (upd_tx_dly),
      .afe_tx_sym  (afe_tx_sym),
      .afe_tx_en   (afe_tx_en),
      .tx_active   (tx_active)
  );

  // ==========================================================================
  // Busy bits
  // ==========================================================================
  pk_aln_busy u_busy (
      .clk          (clk),
      .rst_n        (rst_n),
      .seq_iss_valid(seq_iss_valid),
      .seq_iss_op   (seq_iss_op),
      .cfg_cmd_delay(cfg_cmd_delay),
      .cfg_rl       (cfg_rl),
      .cfg_wl       (cfg_wl),
      .cfg_wcrcl    (cfg_wcrcl),
      .rd_pending   (rd_pending),
      .wcrc_pending (wcrc_pending),
      .rd_pos_hold  (rd_pos_hold),
      .wcrc_pos_hold(wcrc_pos_hold),
      .tx_active    (tx_active),
      .aln_busy     (aln_busy),
      .aln_pin_busy (aln_pin_busy)
  );

endmodule
