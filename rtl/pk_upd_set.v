// ============================================================================
// pk_upd_set.v : live, shadow and previous copies of one setting
// ============================================================================

module pk_upd_set #(
    parameter integer         W     = 13,
    parameter         [W-1:0] RESET = {W{1'b0}}
) (
    input wire clk,
    input wire rst_n,

    // Writes, in priority order
    input wire         restore,
    input wire [W-1:0] restore_value,
    input wire         load,
    input wire         probe_en,
    input wire [W-1:0] probe_value,
    input wire         rollback,
    input wire         swap,
    input wire         shadow_we,
    input wire [W-1:0] shadow_value,

    // Burst of the lane in flight
    input wire hold,

    // Copies and the AFE register
    output reg  [W-1:0] live,
    output reg  [W-1:0] shadow,
    output reg  [W-1:0] prev,
    output reg  [W-1:0] afe,
    output wire         differs
);

  assign differs = shadow != live;

  // Next values with and without a swap. The swap comes late through the
  // command arbitration and reaches every copy of the slice, so it is the
  // select of the last gate and meets no other term before it. A write in
  // the same clock wins over the swap in the swapped values.
  wire         write_first = restore || (load && probe_en) || rollback;
  reg  [W-1:0] live_kept;
  reg  [W-1:0] prev_kept;
  reg  [W-1:0] shadow_next;

  always @(*) begin
    live_kept   = live;
    prev_kept   = prev;
    shadow_next = shadow_we ? shadow_value : shadow;
    if (restore) begin
      live_kept   = restore_value;
      prev_kept   = restore_value;
      shadow_next = restore_value;
    end else if (load && probe_en) begin
      live_kept   = probe_value;
      prev_kept   = probe_value;
      shadow_next = probe_value;
    end else if (rollback) begin
      live_kept   = prev;
      shadow_next = shadow_we ? shadow_value : prev;
    end
  end

  wire [W-1:0] live_swapped = write_first ? live_kept : shadow;
  wire [W-1:0] prev_swapped = write_first ? prev_kept : live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live   <= RESET;
      shadow <= RESET;
      prev   <= RESET;
      afe    <= RESET;
    end else begin
      live   <= swap ? live_swapped : live_kept;
      prev   <= swap ? prev_swapped : prev_kept;
      shadow <= shadow_next;

      // Probe where enabled, live elsewhere, kept while the lane is busy
      if (!hold) begin
        afe <= probe_en ? probe_value : live;
      end
    end
  end

endmodule
