module lgn_walk_cache_victim
  import lgn_pkg::*;
#(
    parameter int unsigned WC_ENTRIES = lgn_pkg::WC_ENTRIES,
    parameter int unsigned ENTRY_W = $clog2(WC_ENTRIES)
) (
    input  logic [WC_ENTRIES-1:0] valid_i,
    input  logic [WC_ENTRIES-1:0] same_i,
    input  logic [   ENTRY_W-1:0] pointer_i,
    output logic [   ENTRY_W-1:0] victim_o
);

  always_comb begin
    victim_o = pointer_i;
    if (|same_i) begin
      for (int i = WC_ENTRIES - 1; i >= 0; i--) begin
        if (same_i[i]) begin
          victim_o = ENTRY_W'(i);
        end
      end
    end else if (!(&valid_i)) begin
      for (int i = WC_ENTRIES - 1; i >= 0; i--) begin
        if (!valid_i[i]) begin
          victim_o = ENTRY_W'(i);
        end
      end
    end
  end

endmodule
