module lgn_ptw_queue
  import lgn_pkg::*;
#(
    parameter int unsigned WALK_QUEUE_DEPTH = lgn_pkg::WALK_QUEUE_DEPTH
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      push_i,
    input  walk_req_t push_data_i,
    input  logic      inval_i,
    output logic      head_valid_o,
    output walk_req_t head_data_o,
    input  logic      head_take_i,
    output logic      stale_o,
    output logic      busy_o
);

  localparam int unsigned PTR_W = $clog2(WALK_QUEUE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(WALK_QUEUE_DEPTH + 1);

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] stale_count;
  logic [WALK_QUEUE_DEPTH-1:0] stale_flags;

  logic head_valid;
  logic head_stale;
  walk_req_t head_data;
  logic read_pending;
  logic read_stale;

  logic head_free;
  logic bypass;
  logic write;
  logic read;
  logic push_stale;
  logic read_idle;

  // a push always takes the RAM port and reads use the free cycles
  assign head_free = !head_valid || head_take_i;
  assign bypass = push_i && count == '0 && !read_pending && head_free;
  assign write = push_i && !bypass;
  assign read = !write && read_idle;
  assign push_stale = push_data_i.stale || inval_i;

  // the payload sits in RAM macros and the stale flags in flops, because an
  // invalidation must mark every held request in one cycle
  localparam int unsigned PAYLOAD_W = $bits(walk_req_t);
  localparam int unsigned FLOP_BITS_MAX = 1024;

  walk_req_t read_data;

  if (WALK_QUEUE_DEPTH * PAYLOAD_W > FLOP_BITS_MAX) begin : g_ram
    // the last entry is kept in flops, so that the others fill register files of 64 rows
    localparam int unsigned LANE_W = 64;
    localparam int unsigned LANES = (PAYLOAD_W + LANE_W - 1) / LANE_W;
    localparam int unsigned RAM_DEPTH = WALK_QUEUE_DEPTH - 1;
    localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
    localparam logic [PTR_W-1:0] LAST = PTR_W'(WALK_QUEUE_DEPTH - 1);

    logic      [LANES*LANE_W-1:0] ram_wdata;
    logic      [LANES*LANE_W-1:0] ram_rdata;
    logic      [  RAM_ADDR_W-1:0] ram_addr;
    logic                         ram_enable;
    logic                         write_last;
    logic                         read_last;
    logic                         last_pending;
    walk_req_t                    last_entry;

    assign write_last = write_ptr == LAST;
    assign read_last  = read_ptr == LAST;
    assign ram_wdata  = (LANES * LANE_W)'(push_data_i);
    assign ram_addr   = write ? RAM_ADDR_W'(write_ptr) : RAM_ADDR_W'(read_ptr);
    assign ram_enable = (write && !write_last) || (read && !read_last);

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      lgn_sram_sp #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(LANE_W)
      ) u_ram (
          .clk_i  (clk_i),
          .ce_i   (ram_enable),
          .we_i   (write),
          .addr_i (ram_addr),
          .wdata_i(ram_wdata[lane*LANE_W+:LANE_W]),
          .rdata_o(ram_rdata[lane*LANE_W+:LANE_W])
      );
    end

    // last entry
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        last_pending <= 1'b0;
      end else begin
        last_pending <= read && read_last;
      end
    end

    always_ff @(posedge clk_i) begin
      if (write && write_last) begin
        last_entry <= push_data_i;
      end
    end

    assign read_data = last_pending ? last_entry : ram_rdata[PAYLOAD_W-1:0];

    logic unused_lane_bits;
    assign unused_lane_bits = ^ram_rdata[LANES*LANE_W-1:PAYLOAD_W];
  end else begin : g_flops
    // a queue this small (as in the proofs) costs fewer cells in flops than a macro
    walk_req_t store[WALK_QUEUE_DEPTH];

    always_ff @(posedge clk_i) begin
      if (write) begin
        store[write_ptr] <= push_data_i;
      end
      if (read) begin
        read_data <= store[read_ptr];
      end
    end
  end

  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(WALK_QUEUE_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // a compare per entry, because a pointer index could pass the end of the flags
  logic read_flag;

  always_comb begin
    read_flag = 1'b0;
    for (int i = 0; i < WALK_QUEUE_DEPTH; i++) begin
      if (read_ptr == PTR_W'(i)) begin
        read_flag = stale_flags[i];
      end
    end
  end

  // The counts are chosen by the late push at the end, from values formed without it, because
  // the push comes from the main TLB's compare in the same cycle.
  logic [COUNT_W-1:0] count_next;
  logic [COUNT_W-1:0] count_up;
  logic [COUNT_W-1:0] count_idle;
  logic [COUNT_W-1:0] stale_next;
  logic [COUNT_W-1:0] stale_up;
  logic [COUNT_W-1:0] stale_idle;

  assign read_idle  = count != '0 && !read_pending && head_free;
  assign count_up   = count + 1'b1;
  assign count_idle = read_idle ? count - 1'b1 : count;
  assign count_next = write ? count_up : count_idle;
  assign stale_up   = stale_count + 1'b1;
  assign stale_idle = (read_idle && read_flag) ? stale_count - 1'b1 : stale_count;
  assign stale_next = write ? (push_stale ? stale_up : stale_count) : stale_idle;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
      stale_count <= '0;
      read_pending <= 1'b0;
      head_valid <= 1'b0;
    end else begin
      if (write) begin
        write_ptr <= advance(write_ptr);
      end
      if (read) begin
        read_ptr <= advance(read_ptr);
      end
      count <= count_next;
      if (inval_i) begin
        stale_count <= count_next;
      end else begin
        stale_count <= stale_next;
      end
      read_pending <= read;
      if (bypass || read_pending) begin
        head_valid <= 1'b1;
      end else if (head_take_i) begin
        head_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (inval_i) begin
      stale_flags <= '1;
    end else if (write) begin
      for (int i = 0; i < WALK_QUEUE_DEPTH; i++) begin
        if (write_ptr == PTR_W'(i)) begin
          stale_flags[i] <= push_stale;
        end
      end
    end
    if (read) begin
      read_stale <= read_flag || inval_i;
    end else if (inval_i) begin
      read_stale <= 1'b1;
    end
    if (bypass) begin
      head_data  <= push_data_i;
      head_stale <= push_stale;
    end else if (read_pending) begin
      head_data  <= read_data;
      head_stale <= read_stale || inval_i;
    end else if (inval_i) begin
      head_stale <= 1'b1;
    end
  end

  always_comb begin
    head_data_o = head_data;
    head_data_o.stale = head_stale;
  end

  assign head_valid_o = head_valid;
  assign stale_o = stale_count != '0 || (read_pending && read_stale) || (head_valid && head_stale);
  assign busy_o = count != '0 || read_pending || head_valid;

endmodule
