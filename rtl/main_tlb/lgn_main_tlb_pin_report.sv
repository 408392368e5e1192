module lgn_main_tlb_pin_report
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ends of a PIN fill: dropped on arrival or in the queue, written to a set or a superpage entry
    input logic drop_arrive_i,
    input logic drop_queued_i,
    input logic set_written_i,
    input logic set_filtered_i,
    input logic set_pinned_i,
    input logic sp_arrive_i,
    input logic sp_written_i,
    input logic sp_pinned_i,
    input logic lost_i,

    lgn_flow_if.source pin_fill
);

  // The command queue lets one PIN wait at a time, so no two ends meet in a cycle. The report leaves
  // one cycle after the end.
  logic end_now;
  pin_fill_status_e end_status;
  logic valid_q;
  pin_fill_status_e status_q;

  always_comb begin
    end_now = 1'b1;
    end_status = PIN_FILL_DROPPED;
    if (drop_arrive_i || drop_queued_i) begin
      end_status = PIN_FILL_DROPPED;
    end else if (set_written_i) begin
      if (set_filtered_i) begin
        end_status = PIN_FILL_DROPPED;
      end else begin
        end_status = set_pinned_i ? PIN_FILL_PINNED : PIN_FILL_LIMIT;
      end
    end else if (sp_arrive_i) begin
      if (sp_pinned_i) begin
        end_status = PIN_FILL_PINNED;
      end else if (sp_written_i) begin
        end_status = PIN_FILL_LIMIT;
      end
    end else if (!lost_i) begin
      end_now = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= end_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_now) begin
      status_q <= end_status;
    end
  end

  assign pin_fill.valid = valid_q;
  assign pin_fill.data.status = status_q;

endmodule
