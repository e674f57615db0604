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

    // Copies and the AFE register
    output reg  [W-1:0] live,
    output reg  [W-1:0] shadow,
    output reg  [W-1:0] prev,
    output reg  [W-1:0] afe,
    output wire         differs
);

  assign differs = shadow != live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live   <= RESET;
      shadow <= RESET;
      prev   <= RESET;
      afe    <= RESET;
    end else begin
      if (restore) begin
        live   <= restore_value;
        shadow <= restore_value;
        prev   <= restore_value;
      end else if (load && probe_en) begin
        live   <= probe_value;
        shadow <= probe_value;
        prev   <= probe_value;
      end else if (rollback) begin
        live   <= prev;
        shadow <= shadow_we ? shadow_value : prev;
      end else if (swap) begin
        live <= shadow;
        prev <= live;
        if (shadow_we) shadow <= shadow_value;
      end else if (shadow_we) begin
        shadow <= shadow_value;
      end

      // Probe where enabled, live elsewhere
      afe <= probe_en ? probe_value : live;
    end
  end

endmodule
