module lgn_ctx_dir_walker
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic             start_i,
    input logic [DID_W-1:0] did_i,
    input logic [PID_W-1:0] pid_i,
    input logic [PPN_W-1:0] ddt_ppn_i,

    lgn_mem_rd_if.requester mem_rd,

    output logic         busy_o,
    output logic         done_o,
    output logic         ok_o,
    output fault_cause_e cause_o,
    output logic         pide_o,
    output logic         suppress_o,
    output ctx_t         ctx_o
);

  localparam logic [MEM_TAG_W-1:0] WALK_TAG = '0;
  localparam int unsigned CTX_WORDS = 4;
  localparam logic [MEM_RD_BEAT_W-1:0] L1_BEATS = MEM_RD_BEAT_W'(0);
  localparam logic [MEM_RD_BEAT_W-1:0] CTX_BEATS = MEM_RD_BEAT_W'(CTX_BYTES / 8 - 1);
  localparam logic [MEM_RD_BEAT_W-1:0] PT_BEATS = MEM_RD_BEAT_W'(PT_ENTRY_BYTES / 8 - 1);

  typedef enum logic [3:0] {
    WALK_IDLE,
    WALK_L1_REQ,
    WALK_L1_RSP,
    WALK_CTX_REQ,
    WALK_CTX_RSP,
    WALK_CTX_CHECK,
    WALK_PT_REQ,
    WALK_PT_RSP,
    WALK_PT_CHECK,
    WALK_DONE
  } walk_state_e;

  walk_state_e                        state;
  logic        [DDT_LEAF_INDEX_W-1:0] leaf_index;
  logic        [           PID_W-1:0] pid;
  logic        [            PA_W-1:0] addr;
  logic        [   MEM_RD_BEAT_W-1:0] beats;
  logic        [   MEM_RD_BEAT_W-1:0] beat;
  logic                               read_error;
  logic        [      MEM_DATA_W-1:0] words         [CTX_WORDS];
  logic                               upper_nonzero;
  logic                               beat_valid;

  assign beat_valid = mem_rd.rsp_valid && (mem_rd.rsp_tag == WALK_TAG);

  // context fields
  dc_word0_t     dc0;
  ppn_word_t     dc1;
  ppn_word_t     dc2;
  ppn_word_t     dc3;
  pt_word0_t     pt0;
  ppn_word_t     pt1;
  logic          stage1_used;
  logic          stage2_used;
  logic          ctx_misconfig;
  logic          pid_in_range;
  logic          pt_bad;

  ddt_l1_entry_t rsp_l1;

  assign rsp_l1 = ddt_l1_entry_t'(mem_rd.rsp_data);
  assign dc0 = dc_word0_t'(words[0]);
  assign dc1 = ppn_word_t'(words[1]);
  assign dc2 = ppn_word_t'(words[2]);
  assign dc3 = ppn_word_t'(words[3]);
  assign pt0 = pt_word0_t'(words[0]);
  assign pt1 = ppn_word_t'(words[1]);

  assign stage1_used = (dc0.mode == MODE_S1) || (dc0.mode == MODE_NESTED);
  assign stage2_used = (dc0.mode == MODE_S2) || (dc0.mode == MODE_NESTED);

  // a process table larger than a page must be aligned to its size
  localparam int unsigned PT_ALIGN_W = PT_SIZE_MAX + $clog2(PT_ENTRY_BYTES) - PAGE_W;

  logic [PT_ALIGN_W-1:0] pt_align_mask;
  logic                  pt_misconfig;

  always_comb begin
    for (int k = 0; k < PT_ALIGN_W; k++) begin
      pt_align_mask[k] = 32'(k) + PAGE_W < 32'(dc0.pt_size) + $clog2(PT_ENTRY_BYTES);
    end
  end

  assign pt_misconfig = (dc0.pt_size > 5'(PT_SIZE_MAX)) ||
      ((dc3.ppn[PT_ALIGN_W-1:0] & pt_align_mask) != '0);

  assign ctx_misconfig = (dc0.mode > MODE_NESTED) || (dc0.reserved != '0) ||
      (dc1.reserved != '0) || (dc2.reserved != '0) || (dc3.reserved != '0) || upper_nonzero ||
      (stage2_used && (dc2.ppn[1:0] != 2'b00)) || (stage1_used && dc0.pide && pt_misconfig);

  ctx_t dc_ctx;

  assign dc_ctx = '{
          mode: ctx_mode_e'(dc0.mode),
          s1_fmt: s1_fmt_e'(dc0.s1_fmt),
          s2_fmt: s2_fmt_e'(dc0.s2_fmt),
          ade: dc0.ade,
          stall: dc0.stall,
          suppress: dc0.suppress,
          sum: dc0.sum,
          pide: dc0.pide,
          pre: dc0.pre,
          vmid: dc0.vmid,
          asid: dc0.asid,
          s1_root: dc1.ppn,
          s2_root: dc2.ppn
      };

  assign pid_in_range = (pid >> dc0.pt_size) == '0;
  assign pt_bad = !pt0.valid || (pt0.reserved_lo != '0) || (pt0.reserved_hi != '0) ||
      (pt1.reserved != '0);

  // read requests
  assign mem_rd.req_valid = (state == WALK_L1_REQ) || (state == WALK_CTX_REQ) ||
      (state == WALK_PT_REQ);
  assign mem_rd.req_addr = addr;
  assign mem_rd.req_beats = beats;
  assign mem_rd.req_tag = WALK_TAG;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state         <= WALK_IDLE;
      beat          <= '0;
      read_error    <= 1'b0;
      upper_nonzero <= 1'b0;
      ok_o          <= 1'b0;
      cause_o       <= CAUSE_NONE;
      pide_o        <= 1'b0;
      suppress_o    <= 1'b0;
    end else begin
      unique case (state)
        WALK_IDLE: begin
          if (start_i) begin
            state      <= WALK_L1_REQ;
            read_error <= 1'b0;
            ok_o       <= 1'b0;
            cause_o    <= CAUSE_NONE;
            pide_o     <= 1'b0;
            suppress_o <= 1'b0;
          end
        end

        WALK_L1_REQ: begin
          if (mem_rd.req_ready) begin
            state <= WALK_L1_RSP;
          end
        end

        WALK_L1_RSP: begin
          if (beat_valid) begin
            words[0] <= mem_rd.rsp_data;
            if (mem_rd.rsp_err) begin
              cause_o <= CAUSE_DIR_ACCESS;
              state   <= WALK_DONE;
            end else if (!rsp_l1.valid || (rsp_l1.reserved_lo != '0) ||
                         (rsp_l1.reserved_hi != '0)) begin
              cause_o <= CAUSE_DDT_INVALID;
              state   <= WALK_DONE;
            end else begin
              state <= WALK_CTX_REQ;
            end
          end
        end

        WALK_CTX_REQ: begin
          beat          <= '0;
          upper_nonzero <= 1'b0;
          if (mem_rd.req_ready) begin
            state <= WALK_CTX_RSP;
          end
        end

        WALK_CTX_RSP: begin
          if (beat_valid) begin
            beat <= beat + 1'b1;
            if (mem_rd.rsp_err) begin
              read_error <= 1'b1;
            end
            if (beat < MEM_RD_BEAT_W'(CTX_WORDS)) begin
              words[beat[1:0]] <= mem_rd.rsp_data;
            end else if (mem_rd.rsp_data != '0) begin
              upper_nonzero <= 1'b1;
            end
            if (mem_rd.rsp_last) begin
              state <= WALK_CTX_CHECK;
            end
          end
        end

        WALK_CTX_CHECK: begin
          // faults after a valid context carry its PIDE and SUPPRESS bits
          if (!read_error && dc0.valid) begin
            pide_o     <= dc0.pide;
            suppress_o <= dc0.suppress;
          end
          if (read_error) begin
            cause_o <= CAUSE_DIR_ACCESS;
            state   <= WALK_DONE;
          end else if (!dc0.valid) begin
            cause_o <= CAUSE_CTX_INVALID;
            state   <= WALK_DONE;
          end else if (ctx_misconfig) begin
            cause_o <= CAUSE_CTX_MISCONFIG;
            state   <= WALK_DONE;
          end else if (dc0.pide && stage1_used && !pid_in_range) begin
            cause_o <= CAUSE_PT_INVALID;
            state   <= WALK_DONE;
          end else if (dc0.pide && stage1_used) begin
            state <= WALK_PT_REQ;
          end else begin
            ok_o  <= 1'b1;
            state <= WALK_DONE;
          end
          ctx_o <= dc_ctx;
        end

        WALK_PT_REQ: begin
          beat <= '0;
          if (mem_rd.req_ready) begin
            state <= WALK_PT_RSP;
          end
        end

        WALK_PT_RSP: begin
          if (beat_valid) begin
            beat <= beat + 1'b1;
            if (mem_rd.rsp_err) begin
              read_error <= 1'b1;
            end
            words[beat[1:0]] <= mem_rd.rsp_data;
            if (mem_rd.rsp_last) begin
              state <= WALK_PT_CHECK;
            end
          end
        end

        WALK_PT_CHECK: begin
          if (read_error) begin
            cause_o <= CAUSE_DIR_ACCESS;
          end else if (pt_bad) begin
            cause_o <= CAUSE_PT_INVALID;
          end else begin
            ok_o <= 1'b1;
          end
          ctx_o.asid    <= pt0.asid;
          ctx_o.s1_root <= pt1.ppn;
          state         <= WALK_DONE;
        end

        WALK_DONE: begin
          state <= WALK_IDLE;
        end

        default: begin
          state <= WALK_IDLE;
        end
      endcase
    end
  end

  // request address and length, loaded on the way into each request state
  always_ff @(posedge clk_i) begin
    if (state == WALK_IDLE && start_i) begin
      leaf_index <= did_i[DDT_LEAF_INDEX_W-1:0];
      pid <= pid_i;
      addr <= ppn_to_pa(ddt_ppn_i) | PA_W'({did_i[DID_W-1:DDT_LEAF_INDEX_W], 3'b000});
      beats <= L1_BEATS;
    end else if (state == WALK_L1_RSP) begin
      addr  <= {rsp_l1.ppn, leaf_index, 6'b000000};
      beats <= CTX_BEATS;
    end else if (state == WALK_CTX_CHECK) begin
      addr  <= ppn_to_pa(dc3.ppn) | PA_W'({pid, 4'b0000});
      beats <= PT_BEATS;
    end
  end

  assign busy_o = state != WALK_IDLE;
  assign done_o = state == WALK_DONE;

endmodule
