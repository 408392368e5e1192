module lgn_sram_sp #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 128,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef LGN_ASAP7_MACROS
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned REGFILE_DEPTH = 64;
  localparam int unsigned REGFILE_WIDTH = 64;
  localparam int unsigned REGFILE_ADDR_W = $clog2(REGFILE_DEPTH);

  // a shallower array takes the low rows of the macro, the upper address bits are tied low
  if (DEPTH <= MACRO_DEPTH && WIDTH == 128) begin : g_macro_256x128
    fakeram_256x128 u_macro (
        .clk   (clk_i),
        .ce_in (ce_i),
        .we_in (we_i),
        .addr_in(MACRO_ADDR_W'(addr_i)),
        .wd_in (wdata_i),
        .rd_out(rdata_o)
    );
  end else if (DEPTH <= REGFILE_DEPTH && WIDTH == REGFILE_WIDTH) begin : g_regfile_64x64
    // the 1R1W register file serves as one port, both clocks on clk_i and every bit written
    fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (ce_i && !we_i),
        .wen_in   (ce_i && we_i),
        .raddr_in (REGFILE_ADDR_W'(addr_i)),
        .waddr_in (REGFILE_ADDR_W'(addr_i)),
        .wdata_in (wdata_i),
        .wmask_in ({REGFILE_WIDTH{1'b1}}),
        .rdata_out(rdata_o)
    );
  end else begin : g_unmapped
    $error("lgn_sram_sp: no macro for this shape");
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  // read data is defined only in the cycle after a read, as in the macro
  always_ff @(posedge clk_i) begin
    if (ce_i && we_i) begin
      mem[addr_i] <= wdata_i;
    end
    if (ce_i && !we_i) begin
      rdata_o <= mem[addr_i];
    end else begin
      rdata_o <= 'x;
    end
  end
`endif

endmodule
