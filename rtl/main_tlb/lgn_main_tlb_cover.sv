module lgn_main_tlb_cover
  import lgn_pkg::*;
#(
    parameter int unsigned TLB_SETS  = lgn_pkg::TLB_SETS,
    parameter int unsigned TLB_SET_W = $clog2(TLB_SETS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic inval_valid,
    input logic fill_valid,
    input logic fill_waiting,
    input logic pin_limit,
    input logic fill_drop,
    input logic pin_fill_full,

    // PIN fills ended at the write stage, and fills that overwrote the way their lookup named
    input logic pin_fill_pinned,
    input logic pin_fill_limit,
    input logic replace_clean,
    input logic replace_pinned,

    // set hits and queued fills, with the guest and process of each
    input logic                 set_hit,
    input logic [TLB_SET_W-1:0] hit_set,
    input logic [   VMID_W-1:0] hit_vmid,
    input logic [    PID_W-1:0] hit_pid,
    input logic                 walk_valid,
    input logic [CTX_IDX_W-1:0] walk_ctx_idx,
    input logic [    PID_W-1:0] walk_pid,
    input logic                 fill_push,
    input logic [TLB_SET_W-1:0] fill_set,
    input logic [   VMID_W-1:0] fill_vmid,
    input logic [CTX_IDX_W-1:0] fill_ctx_idx,

    // full clear while some entry is pinned
    input logic clear_all,
    input logic any_pinned_now,

    // writes forwarded into the victim stage, and the fill written from it
    input logic victim_update,
    input logic touch,
    input logic pin,
    input logic scan_clear,
    input logic victim_fill,
    input logic head_valid,
    input logic set_fill
);

  // an invalidation passes while a walk result arrives or waits to be written
  cp_inval_hits_returning_walk :
  cover property (@(posedge clk_i) disable iff (!rst_ni) inval_valid && (fill_valid || fill_waiting));

  // a PIN finds its set or the superpage array at the pin limit
  cp_pin_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pin_limit);

  // a fill finds the queue full and is dropped
  cp_fill_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_drop);

  // the fill that serves a waiting PIN finds the queue full with none leaving, and takes the spare
  // entry
  cp_pin_fill_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pin_fill_full);

  // a PIN completes from its fill, pinned or at the pin limit
  cp_pin_fill_pinned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pin_fill_pinned);

  cp_pin_fill_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pin_fill_limit);

  // a write's fill overwrites the clean copy that its lookup named, unpinned or pinned
  cp_fill_over_clean :
  cover property (@(posedge clk_i) disable iff (!rst_ni) replace_clean);

  cp_fill_over_pinned_clean :
  cover property (@(posedge clk_i) disable iff (!rst_ni) replace_pinned);

  // a fill carries no process ID, so it takes the one of the last walk sent for its context
  logic [PID_W-1:0] walk_pid_q[2**CTX_IDX_W];

  always_ff @(posedge clk_i) begin
    if (walk_valid) begin
      walk_pid_q[walk_ctx_idx] <= walk_pid;
    end
  end

  // last guest and process that hit or filled each set
  logic seen_q[TLB_SETS];
  logic [VMID_W-1:0] seen_vmid_q[TLB_SETS];
  logic [PID_W-1:0] seen_pid_q[TLB_SETS];
  logic [PID_W-1:0] fill_pid;
  logic hit_other_guest;
  logic fill_other_guest;

  assign fill_pid = walk_pid_q[fill_ctx_idx];
  assign hit_other_guest = set_hit && seen_q[hit_set] && (seen_pid_q[hit_set] == hit_pid) &&
      (seen_vmid_q[hit_set] != hit_vmid);
  assign fill_other_guest = fill_push && seen_q[fill_set] && (seen_pid_q[fill_set] == fill_pid) &&
      (seen_vmid_q[fill_set] != fill_vmid);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < TLB_SETS; s++) begin
        seen_q[s] <= 1'b0;
      end
    end else begin
      if (set_hit) begin
        seen_q[hit_set] <= 1'b1;
        seen_vmid_q[hit_set] <= hit_vmid;
        seen_pid_q[hit_set] <= hit_pid;
      end
      if (fill_push) begin
        seen_q[fill_set] <= 1'b1;
        seen_vmid_q[fill_set] <= fill_vmid;
        seen_pid_q[fill_set] <= fill_pid;
      end
    end
  end

  // two guests with one process ID hit or fill the same set
  cp_two_guests_one_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit_other_guest || fill_other_guest);

  // a quiesce in invalidate mode clears a pinned entry; its full clear reaches the main TLB as an
  // INV_ALL op, which an INVAL_ALL command also sends
  cp_flush_clears_pin :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clear_all && any_pinned_now);

  // victim stage forwarding, each case followed by the fill that uses it
  logic forward_touch_q;
  logic forward_pin_q;
  logic forward_clear_q;
  logic forward_fill_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      forward_touch_q <= 1'b0;
      forward_pin_q   <= 1'b0;
      forward_clear_q <= 1'b0;
      forward_fill_q  <= 1'b0;
    end else begin
      forward_touch_q <= victim_update && touch;
      forward_pin_q   <= victim_update && pin;
      forward_clear_q <= victim_update && scan_clear;
      forward_fill_q  <= victim_fill;
    end
  end

  cp_fill_behind_touch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forward_touch_q && set_fill);

  cp_fill_behind_pin :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forward_pin_q && set_fill);

  cp_fill_behind_scan_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forward_clear_q && set_fill);

  cp_two_fills_one_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forward_fill_q && set_fill);

  // an invalidate-all meets a fill whose victim is already registered, and drops it
  cp_clear_all_beside_victim :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clear_all && head_valid);

endmodule
