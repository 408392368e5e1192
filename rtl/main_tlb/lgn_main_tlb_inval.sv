module lgn_main_tlb_inval
  import lgn_pkg::*;
  import lgn_main_tlb_pkg::*;
#(
    parameter int unsigned TLB_SETS  = lgn_pkg::TLB_SETS,
    parameter int unsigned TLB_SET_W = $clog2(TLB_SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    // invalidation accepted from the pipe, then at the compare stage
    input logic       accept_i,
    input logic       start_i,
    input inval_key_t start_key_i,
    input logic       split_i,

    // marker accepted by the router
    input logic marker_done_i,

    // filter for lookups
    output logic       filter_o,
    output inval_key_t filter_key_o,

    // scan steps
    output logic                 step_request_o,
    output logic                 step_forced_o,
    output logic [TLB_SET_W-1:0] step_set_o,
    input  logic                 step_grant_i,

    // compare of a scanned set
    output logic                       compare_o,
    output logic       [TLB_SET_W-1:0] compare_set_o,
    input  tlb_entry_t [ TLB_WAYS-1:0] compare_data_i,
    input  logic       [ TLB_WAYS-1:0] compare_valid_i,
    output logic       [ TLB_WAYS-1:0] clear_ways_o,

    output logic busy_o,
    output logic done_o
);

  typedef enum logic [1:0] {
    PH_IDLE,
    PH_ACCEPTED,
    PH_ACTIVE
  } phase_e;

  typedef enum logic [1:0] {
    WALK_NONE,
    WALK_PROBE,
    WALK_SCAN
  } walk_e;

  phase_e phase_q;
  walk_e walk_q;
  inval_key_t inval_q;
  logic filter_q;
  logic marker_pending_q;
  logic step_pending_q;
  logic [TLB_SET_W-1:0] next_set_q;
  logic probe_second_q;
  logic [SCAN_WAIT_W-1:0] wait_q;
  logic compare_q;
  logic compare_last_q;
  logic [TLB_SET_W-1:0] compare_set_q;
  logic done_q;

  logic step_last;
  logic scan_needed;
  logic probe_needed;
  logic finish;

  assign scan_needed = (start_key_i.scope == INV_GPA) || (start_key_i.scope == INV_ASID) ||
      (start_key_i.scope == INV_VMID) || ((start_key_i.scope == INV_VA) && split_i);
  assign probe_needed = (start_key_i.scope == INV_VA) && !split_i;

  // step address
  always_comb begin
    if (walk_q == WALK_SCAN) begin
      step_set_o = next_set_q;
      step_last  = (next_set_q == TLB_SET_W'(TLB_SETS - 1));
    end else begin
      step_set_o = TLB_SET_W
          '(set_index(inval_q.vpn[$bits(index_vpn_t)-1:0], probe_second_q ? PAGE_2M : PAGE_4K));
      step_last = probe_second_q;
    end
  end

  // marker and scan both done
  assign finish = (phase_q == PH_ACTIVE) && !filter_q && !(marker_pending_q && !marker_done_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q <= PH_IDLE;
      walk_q <= WALK_NONE;
      filter_q <= 1'b0;
      marker_pending_q <= 1'b0;
      step_pending_q <= 1'b0;
      next_set_q <= '0;
      probe_second_q <= 1'b0;
      wait_q <= '0;
      compare_q <= 1'b0;
      compare_last_q <= 1'b0;
      compare_set_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      compare_q <= 1'b0;
      compare_last_q <= 1'b0;

      unique case (phase_q)
        PH_IDLE: begin
          if (accept_i) begin
            phase_q <= PH_ACCEPTED;
          end
        end
        PH_ACCEPTED: begin
          if (start_i) begin
            phase_q <= PH_ACTIVE;
            marker_pending_q <= !marker_done_i;
            filter_q <= scan_needed || probe_needed;
            step_pending_q <= scan_needed || probe_needed;
            walk_q <= scan_needed ? WALK_SCAN : (probe_needed ? WALK_PROBE : WALK_NONE);
            next_set_q <= '0;
            probe_second_q <= 1'b0;
            wait_q <= '0;
          end
        end
        PH_ACTIVE: begin
          if (marker_done_i) begin
            marker_pending_q <= 1'b0;
          end
          if (finish) begin
            phase_q <= PH_IDLE;
            walk_q  <= WALK_NONE;
            done_q  <= 1'b1;
          end
        end
        default: phase_q <= PH_IDLE;
      endcase

      // scan steps
      if (step_pending_q) begin
        if (step_grant_i) begin
          wait_q <= '0;
          compare_q <= 1'b1;
          compare_last_q <= step_last;
          compare_set_q <= step_set_o;
          next_set_q <= next_set_q + 1'b1;
          probe_second_q <= 1'b1;
          if (step_last) begin
            step_pending_q <= 1'b0;
          end
        end else if (wait_q != SCAN_WAIT_W'(SCAN_MIN_PERIOD - 1)) begin
          wait_q <= wait_q + 1'b1;
        end
      end

      // the filter stays on through the compare of the last step
      if (compare_q && compare_last_q) begin
        filter_q <= 1'b0;
      end
    end
  end

  assign step_request_o = step_pending_q;
  assign step_forced_o  = step_pending_q && (wait_q == SCAN_WAIT_W'(SCAN_MIN_PERIOD - 1));

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      inval_q <= start_key_i;
    end
  end

  assign filter_o = filter_q;
  assign filter_key_o = inval_q;

  // compare
  assign compare_o = compare_q;
  assign compare_set_o = compare_set_q;

  entry_tag_t compare_tag[TLB_WAYS];

  always_comb begin
    for (int w = 0; w < TLB_WAYS; w++) begin
      compare_tag[w] = '{
          kind: compare_data_i[w].kind,
          vmid: compare_data_i[w].vmid,
          asid: compare_data_i[w].asid,
          is_global: compare_data_i[w].is_global,
          size: compare_data_i[w].size,
          vpn: compare_data_i[w].vpn
      };
      clear_ways_o[w] = compare_q && compare_valid_i[w] &&
          inval_match(compare_tag[w], compare_data_i[w].s1_size, inval_q);
    end
  end

  assign busy_o = (phase_q != PH_IDLE);
  assign done_o = done_q;

endmodule
