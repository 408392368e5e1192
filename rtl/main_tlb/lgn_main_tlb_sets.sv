module lgn_main_tlb_sets
  import lgn_pkg::*;
  import lgn_main_tlb_pkg::*;
#(
    parameter int unsigned TLB_SETS  = lgn_pkg::TLB_SETS,
    parameter int unsigned TLB_SET_W = $clog2(TLB_SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    // set read, data and state in the next cycle
    input  logic                       read_i,
    input  logic       [TLB_SET_W-1:0] read_set_i,
    output tlb_entry_t [ TLB_WAYS-1:0] read_data_o,
    output logic       [ TLB_WAYS-1:0] read_valid_o,
    output logic       [ TLB_WAYS-1:0] read_pinned_o,

    // way write of the fill queue's head, way chosen here unless the head names one
    input  logic                       fill_i,
    input  logic       [TLB_SET_W-1:0] fill_set_i,
    input  tlb_entry_t                 fill_entry_i,
    input  logic                       fill_pin_i,
    input  logic                       replace_i,
    input  logic       [TLB_WAY_W-1:0] replace_way_i,
    input  logic                       replace_pinned_i,
    output logic                       fill_pinned_o,

    // victim stage: the queue holds a head, and the set of the entry that takes its place
    input logic                 head_valid_i,
    input logic [TLB_SET_W-1:0] next_set_i,

    // updates of the set read in the previous cycle
    input logic                 touch_i,
    input logic [TLB_WAY_W-1:0] touch_way_i,
    input logic                 pin_i,
    input logic [TLB_WAY_W-1:0] pin_way_i,
    input logic                 clear_i,
    input logic [ TLB_WAYS-1:0] clear_ways_i,
    input logic                 clear_all_i,

    // some way of the array is pinned
    output logic any_pinned_o
);

  typedef logic [TLB_SET_W-1:0] set_idx_t;

  // a way of fewer sets than a macro uses its low rows
  localparam int unsigned RAM_DEPTH = (TLB_SETS < TLB_MACRO_DEPTH) ? TLB_SETS : TLB_MACRO_DEPTH;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned MACROS_PER_WAY = TLB_SETS / RAM_DEPTH;
  localparam int unsigned MACRO_SEL_W = (MACROS_PER_WAY > 1) ? $clog2(MACROS_PER_WAY) : 1;
  localparam int unsigned PIN_COUNT_W = $clog2(TLB_SETS * TLB_WAYS + 1);

  function automatic logic [MACRO_SEL_W-1:0] macro_of(input set_idx_t set);
    return (MACROS_PER_WAY > 1) ? MACRO_SEL_W'(set >> RAM_ADDR_W) : '0;
  endfunction

  logic [TLB_WAYS-1:0] valid_q[TLB_SETS];
  logic [TLB_WAYS-1:0] pinned_q[TLB_SETS];
  logic [PLRU_W-1:0] plru_q[TLB_SETS];
  logic [TLB_WAY_W-1:0] fill_way;

  logic [TLB_ROW_W-1:0] macro_rdata[TLB_WAYS][MACROS_PER_WAY];

  // macros
  logic [MACRO_SEL_W-1:0] fill_macro;
  logic [MACRO_SEL_W-1:0] read_macro;

  assign fill_macro = macro_of(fill_set_i);
  assign read_macro = macro_of(read_set_i);

  for (genvar w = 0; w < TLB_WAYS; w++) begin : g_way
    for (genvar m = 0; m < MACROS_PER_WAY; m++) begin : g_macro
      logic chip_enable;
      logic write_enable;
      logic [RAM_ADDR_W-1:0] address;

      assign write_enable = fill_i && (fill_way == TLB_WAY_W'(w)) &&
          (fill_macro == MACRO_SEL_W'(m));
      assign chip_enable = write_enable || (read_i && (read_macro == MACRO_SEL_W'(m)));
      assign address = fill_i ? fill_set_i[RAM_ADDR_W-1:0] : read_set_i[RAM_ADDR_W-1:0];

      lgn_sram_sp #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(TLB_ROW_W)
      ) u_sram (
          .clk_i  (clk_i),
          .ce_i   (chip_enable),
          .we_i   (write_enable),
          .addr_i (address),
          .wdata_i({{(TLB_ROW_W - ENTRY_W) {1'b0}}, fill_entry_i}),
          .rdata_o(macro_rdata[w][m])
      );
    end
  end

  // read data of the macro that was read
  if (MACROS_PER_WAY > 1) begin : g_macro_select
    logic [MACRO_SEL_W-1:0] read_macro_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        read_macro_q <= '0;
      end else if (read_i) begin
        read_macro_q <= read_macro;
      end
    end

    for (genvar w = 0; w < TLB_WAYS; w++) begin : g_way
      assign read_data_o[w] = tlb_entry_t'(macro_rdata[w][read_macro_q][ENTRY_W-1:0]);
    end
  end else begin : g_one_macro
    for (genvar w = 0; w < TLB_WAYS; w++) begin : g_way
      assign read_data_o[w] = tlb_entry_t'(macro_rdata[w][0][ENTRY_W-1:0]);
    end
  end

  // lowest invalid way, else the PLRU way, else the lowest unpinned way
  function automatic logic [TLB_WAY_W-1:0] victim_way(input logic [TLB_WAYS-1:0] valid,
                                                      input logic [TLB_WAYS-1:0] pinned,
                                                      input logic [PLRU_W-1:0] plru);
    logic [TLB_WAY_W-1:0] plru_way;
    plru_way = plru_victim(plru);
    if (!(&valid)) begin
      return lowest_way(~valid);
    end else if (!pinned[plru_way]) begin
      return plru_way;
    end
    return lowest_way(~pinned);
  endfunction

  // state read ports: the next head's set for the victim stage, the read set for the compare stage
  logic [TLB_WAYS-1:0] next_state_valid;
  logic [TLB_WAYS-1:0] next_state_pinned;
  logic [  PLRU_W-1:0] next_state_plru;
  logic [TLB_WAYS-1:0] read_state_valid;
  logic [TLB_WAYS-1:0] read_state_pinned;
  logic [  PLRU_W-1:0] read_state_plru;

  assign next_state_valid  = valid_q[next_set_i];
  assign next_state_pinned = pinned_q[next_set_i];
  assign next_state_plru   = plru_q[next_set_i];
  assign read_state_valid  = valid_q[read_set_i];
  assign read_state_pinned = pinned_q[read_set_i];
  assign read_state_plru   = plru_q[read_set_i];

  // the head's set: the bits registered by the victim stage, or the compare-stage update of the
  // cycle before when it wrote that set
  logic [TLB_WAYS-1:0] victim_valid_q;
  logic [TLB_WAYS-1:0] victim_pinned_q;
  logic [PLRU_W-1:0] victim_plru_q;
  logic held_update_q;
  set_idx_t held_set_q;
  logic [TLB_WAYS-1:0] held_valid_q;
  logic [TLB_WAYS-1:0] held_pinned_q;
  logic [PLRU_W-1:0] held_plru_q;
  logic head_held;
  logic [TLB_WAYS-1:0] head_state_valid;
  logic [TLB_WAYS-1:0] head_state_pinned;
  logic [PLRU_W-1:0] head_state_plru;

  assign head_held = held_update_q && (held_set_q == fill_set_i);
  assign head_state_valid = head_held ? held_valid_q : victim_valid_q;
  assign head_state_pinned = head_held ? held_pinned_q : victim_pinned_q;
  assign head_state_plru = head_held ? held_plru_q : victim_plru_q;

  // The way named by a write's lookup is overwritten while its pin bit is still the one that the
  // lookup saw, and keeps the pin bit it has after the updates of the cycle. A PIN fill pins its
  // way while the set holds fewer than TLB_PIN_WAYS_MAX pinned ways. A fill whose hint is pinned
  // never adds a pin, even when the hint names no way of this set.
  logic replace_take;
  logic [WAY_COUNT_W-1:0] head_pinned_count;
  logic fill_pinned;

  always_comb begin
    head_pinned_count = '0;
    for (int w = 0; w < TLB_WAYS; w++) begin
      head_pinned_count = head_pinned_count + WAY_COUNT_W'(head_state_pinned[w]);
    end
  end

  assign replace_take = replace_i && (head_state_pinned[replace_way_i] == replace_pinned_i);
  assign fill_way = replace_take ? replace_way_i : victim_way(
      head_state_valid, head_state_pinned, head_state_plru
  );

  // state of the set read in the previous cycle
  set_idx_t read_set_q;
  logic [TLB_WAYS-1:0] read_valid_q;
  logic [TLB_WAYS-1:0] read_pinned_q;
  logic [PLRU_W-1:0] read_plru_q;

  assign read_valid_o  = read_valid_q;
  assign read_pinned_o = read_pinned_q;

  // update of that set by the compare stage
  logic update;
  logic [TLB_WAYS-1:0] clear_ways;
  logic [TLB_WAYS-1:0] update_valid;
  logic [TLB_WAYS-1:0] update_pinned;
  logic [PLRU_W-1:0] update_plru;

  assign update = touch_i || pin_i || clear_i;
  assign clear_ways = clear_i ? clear_ways_i : '0;

  always_comb begin
    update_valid  = read_valid_q & ~clear_ways;
    update_pinned = read_pinned_q & ~clear_ways;
    if (pin_i) begin
      update_pinned[pin_way_i] = 1'b1;
    end
    update_plru = touch_i ? plru_touch(read_plru_q, touch_way_i) : read_plru_q;
  end

  // the fill row, merged with an update of the same set, in which the fill wins its own way
  logic fill_merge;
  logic [TLB_WAYS-1:0] fill_base_valid;
  logic [TLB_WAYS-1:0] fill_base_pinned;
  logic [TLB_WAYS-1:0] fill_row_valid;
  logic [TLB_WAYS-1:0] fill_row_pinned;
  logic [PLRU_W-1:0] fill_row_plru;

  assign fill_merge = update && (read_set_q == fill_set_i);
  assign fill_base_valid = fill_merge ? update_valid : head_state_valid;
  assign fill_base_pinned = fill_merge ? update_pinned : head_state_pinned;
  assign fill_pinned = replace_take ? fill_base_pinned[fill_way] : (fill_pin_i &&
      !replace_pinned_i && (head_pinned_count < WAY_COUNT_W'(TLB_PIN_WAYS_MAX)));
  assign fill_pinned_o = fill_pinned;

  always_comb begin
    fill_row_valid = fill_base_valid;
    fill_row_pinned = fill_base_pinned;
    fill_row_valid[fill_way] = 1'b1;
    fill_row_pinned[fill_way] = fill_pinned;
    fill_row_plru = plru_touch(head_state_plru, fill_way);
  end

  // victim stage for the head of the next cycle
  logic advance;
  logic next_fill;
  logic [TLB_WAYS-1:0] victim_valid_next;
  logic [TLB_WAYS-1:0] victim_pinned_next;
  logic [PLRU_W-1:0] victim_plru_next;

  // The head stays unless it is written or the queue is empty. A fill always moves the head, so
  // only the set read for the next head can meet the fill of this cycle.
  assign advance   = fill_i || !head_valid_i;
  assign next_fill = fill_i && (fill_set_i == next_set_i);

  always_comb begin
    if (!advance) begin
      victim_valid_next  = head_state_valid;
      victim_pinned_next = head_state_pinned;
      victim_plru_next   = head_state_plru;
    end else if (next_fill) begin
      victim_valid_next  = fill_row_valid;
      victim_pinned_next = fill_row_pinned;
      victim_plru_next   = fill_row_plru;
    end else begin
      victim_valid_next  = next_state_valid;
      victim_pinned_next = next_state_pinned;
      victim_plru_next   = next_state_plru;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_all_i) begin
      victim_valid_q  <= '0;
      victim_pinned_q <= '0;
      victim_plru_q   <= '0;
    end else begin
      victim_valid_q  <= victim_valid_next;
      victim_pinned_q <= victim_pinned_next;
      victim_plru_q   <= victim_plru_next;
    end
  end

  // The compare-stage update is held for a cycle and taken by the head in the next one, so that the
  // late hit of the compare stage only loads flops here. A fill of the same set in this cycle has
  // merged the update into its row, which then wins.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_all_i) begin
      held_update_q <= 1'b0;
    end else begin
      held_update_q <= update && !(fill_i && (read_set_q == fill_set_i));
    end
  end

  always_ff @(posedge clk_i) begin
    held_set_q <= read_set_q;
    held_valid_q <= update_valid;
    held_pinned_q <= update_pinned;
    held_plru_q <= update_plru;
  end

  // rows: a fill and a compare-stage update, each of one set
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_all_i) begin
      for (int s = 0; s < TLB_SETS; s++) begin
        valid_q[s]  <= '0;
        pinned_q[s] <= '0;
        plru_q[s]   <= '0;
      end
    end else begin
      if (update) begin
        valid_q[read_set_q]  <= update_valid;
        pinned_q[read_set_q] <= update_pinned;
        plru_q[read_set_q]   <= update_plru;
      end
      if (fill_i) begin
        valid_q[fill_set_i]  <= fill_row_valid;
        pinned_q[fill_set_i] <= fill_row_pinned;
        plru_q[fill_set_i]   <= fill_row_plru;
      end
    end
  end

  // the read set's state, with the update of this cycle to the same set
  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_set_q <= read_set_i;
      if (clear_all_i) begin
        read_valid_q  <= '0;
        read_pinned_q <= '0;
        read_plru_q   <= '0;
      end else if (update && (read_set_q == read_set_i)) begin
        read_valid_q  <= update_valid;
        read_pinned_q <= update_pinned;
        read_plru_q   <= update_plru;
      end else begin
        read_valid_q  <= read_state_valid;
        read_pinned_q <= read_state_pinned;
        read_plru_q   <= read_state_plru;
      end
    end
  end

  // pinned ways counted from the rows written, so no cycle looks at every set
  logic [PIN_COUNT_W-1:0] pin_count_q;
  logic [PIN_COUNT_W-1:0] pin_count_next;

  function automatic logic [PIN_COUNT_W-1:0] ones(input logic [TLB_WAYS-1:0] ways);
    logic [PIN_COUNT_W-1:0] count;
    count = '0;
    for (int w = 0; w < TLB_WAYS; w++) begin
      count = count + PIN_COUNT_W'(ways[w]);
    end
    return count;
  endfunction

  // A PIN and a scan compare never share a cycle. The fill's own way is counted against the row
  // it merged, so a scan clear of that way in the same cycle is not counted twice.
  logic fill_pin_added;
  logic fill_pin_removed;

  assign fill_pin_added   = fill_i && fill_pinned && !fill_base_pinned[fill_way];
  assign fill_pin_removed = fill_i && !fill_pinned && fill_base_pinned[fill_way];

  always_comb begin
    pin_count_next = pin_count_q;
    if (pin_i) begin
      pin_count_next = pin_count_next + 1'b1;
    end
    if (clear_i) begin
      pin_count_next = pin_count_next - ones(read_pinned_q & clear_ways_i);
    end
    if (fill_pin_added) begin
      pin_count_next = pin_count_next + 1'b1;
    end
    if (fill_pin_removed) begin
      pin_count_next = pin_count_next - 1'b1;
    end
  end

  // registered, so a lookup right after a pin may still skip a size, which only costs a walk
  logic any_pinned_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_all_i) begin
      pin_count_q <= '0;
    end else begin
      pin_count_q <= pin_count_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      any_pinned_q <= 1'b0;
    end else begin
      any_pinned_q <= (pin_count_q != '0);
    end
  end

  assign any_pinned_o = any_pinned_q;

endmodule
