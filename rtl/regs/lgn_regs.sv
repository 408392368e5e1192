module lgn_regs
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

           lgn_apb_if.slave   apb,
           lgn_cfg_if.regs    cfg,
           lgn_cq_csr_if.regs cq,
           lgn_fq_csr_if.regs fq,
           lgn_pq_csr_if.regs pq,
           lgn_perf_if.regs   perf,
    input  logic              quiesced_i,
    output logic              irq_o
);

  // register offsets
  localparam logic [APB_ADDR_W-1:0] OFF_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] OFF_CAP = 12'h004;
  localparam logic [APB_ADDR_W-1:0] OFF_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] OFF_VERSION = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] OFF_DDT_BASE_LO = 12'h010;
  localparam logic [APB_ADDR_W-1:0] OFF_DDT_BASE_HI = 12'h014;
  localparam logic [APB_ADDR_W-1:0] OFF_CQ_BASE_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] OFF_CQ_BASE_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] OFF_CQ_SIZE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] OFF_CQ_HEAD = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] OFF_CQ_TAIL = 12'h030;
  localparam logic [APB_ADDR_W-1:0] OFF_CQ_CTRL = 12'h034;
  localparam logic [APB_ADDR_W-1:0] OFF_CQ_STATUS = 12'h038;
  localparam logic [APB_ADDR_W-1:0] OFF_FQ_BASE_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] OFF_FQ_BASE_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] OFF_FQ_SIZE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] OFF_FQ_HEAD = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] OFF_FQ_TAIL = 12'h050;
  localparam logic [APB_ADDR_W-1:0] OFF_FQ_CTRL = 12'h054;
  localparam logic [APB_ADDR_W-1:0] OFF_FQ_STATUS = 12'h058;
  localparam logic [APB_ADDR_W-1:0] OFF_IRQ_STATUS = 12'h060;
  localparam logic [APB_ADDR_W-1:0] OFF_IRQ_ENABLE = 12'h064;
  localparam logic [APB_ADDR_W-1:0] OFF_FQ_MSI_ADDR_LO = 12'h068;
  localparam logic [APB_ADDR_W-1:0] OFF_FQ_MSI_ADDR_HI = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] OFF_FQ_MSI_DATA = 12'h070;
  localparam logic [APB_ADDR_W-1:0] OFF_PWR_CTRL = 12'h080;
  localparam logic [APB_ADDR_W-1:0] OFF_PWR_STATUS = 12'h084;
  localparam logic [APB_ADDR_W-1:0] OFF_RESUME = 12'h088;
  localparam logic [APB_ADDR_W-1:0] OFF_PQ_BASE_LO = 12'h090;
  localparam logic [APB_ADDR_W-1:0] OFF_PQ_BASE_HI = 12'h094;
  localparam logic [APB_ADDR_W-1:0] OFF_PQ_SIZE = 12'h098;
  localparam logic [APB_ADDR_W-1:0] OFF_PQ_HEAD = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] OFF_PQ_TAIL = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] OFF_PQ_CTRL = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] OFF_PQ_STATUS = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] OFF_PQ_MSI_ADDR_LO = 12'h0AC;
  localparam logic [APB_ADDR_W-1:0] OFF_PQ_MSI_ADDR_HI = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] OFF_PQ_MSI_DATA = 12'h0B4;
  localparam logic [APB_ADDR_W-1:0] OFF_PERF_BASE = 12'h100;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4C47_4E01;
  localparam logic [APB_DATA_W-1:0] CAP_VALUE = 32'h0008_03F4;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = APB_DATA_W'({VERSION_MAJOR, VERSION_MINOR});
  localparam int unsigned NUM_COUNTERS = 17;
  localparam int unsigned PERF_INDEX_W = 5;
  localparam int unsigned PERF_SLOTS = 2 ** PERF_INDEX_W;
  localparam int unsigned HI_ADDR_W = PA_W - 32;

  // interrupt status bits
  localparam int unsigned IRQ_W = 9;
  localparam int unsigned IRQ_SYNC = 0;
  localparam int unsigned IRQ_CQ_ERR = 1;
  localparam int unsigned IRQ_FAULT = 2;
  localparam int unsigned IRQ_FQ_OVF = 3;
  localparam int unsigned IRQ_FQ_WERR = 4;
  localparam int unsigned IRQ_PRQ = 5;
  localparam int unsigned IRQ_PQ_OVF = 6;
  localparam int unsigned IRQ_PQ_WERR = 7;
  localparam int unsigned IRQ_PRGR_FULL = 8;
  localparam logic [IRQ_W-1:0] IRQ_FQ_BITS = 9'b0_0001_1100;
  localparam logic [IRQ_W-1:0] IRQ_PQ_BITS = 9'b0_1110_0000;

  localparam int unsigned CQ_STATUS_PRGR_FULL = 10;

  localparam logic [1:0] FIELD_RESERVED = 2'd3;
  localparam logic [HYST_W-1:0] IDLE_HYST_RESET = 8'd16;

  // access phase
  logic out_of_reset;
  logic access;
  logic [APB_ADDR_W-1:0] offset;
  logic [APB_DATA_W-1:0] wdata;
  logic write;
  logic decode_hit;
  logic decode_ro;
  logic access_error;
  logic write_ok;
  logic [APB_DATA_W-1:0] read_data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign access = apb.psel && apb.penable && out_of_reset;
  assign offset = {apb.paddr[APB_ADDR_W-1:2], 2'b00};
  assign wdata  = apb.pwdata;
  assign write  = apb.pwrite;

  // register state
  dir_mode_e dir_mode_q;
  logic [PF_DIST_W-1:0] pf_dist_q;
  logic [31:13] ddt_base_lo_q;
  logic [HI_ADDR_W-1:0] ddt_base_hi_q;
  logic [31:12] cq_base_lo_q;
  logic [HI_ADDR_W-1:0] cq_base_hi_q;
  logic [QUEUE_SIZE_W-1:0] cq_size_q;
  logic [QUEUE_IDX_W-1:0] cq_tail_q;
  logic cq_enable_q;
  logic [31:12] fq_base_lo_q;
  logic [HI_ADDR_W-1:0] fq_base_hi_q;
  logic [QUEUE_SIZE_W-1:0] fq_size_q;
  logic [QUEUE_IDX_W-1:0] fq_head_q;
  logic fq_enable_q;
  logic fq_msi_q;
  logic fq_ovf_q;
  logic fq_werr_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [31:2] msi_addr_lo_q;
  logic [HI_ADDR_W-1:0] msi_addr_hi_q;
  logic [MSI_DATA_W-1:0] msi_data_q;
  logic cq_prgr_full_q;
  logic [31:12] pq_base_lo_q;
  logic [HI_ADDR_W-1:0] pq_base_hi_q;
  logic [QUEUE_SIZE_W-1:0] pq_size_q;
  logic [QUEUE_IDX_W-1:0] pq_head_q;
  logic pq_enable_q;
  logic pq_msi_q;
  logic pq_ovf_q;
  logic pq_werr_q;
  logic [31:2] pq_msi_addr_lo_q;
  logic [HI_ADDR_W-1:0] pq_msi_addr_hi_q;
  logic [MSI_DATA_W-1:0] pq_msi_data_q;
  logic qmode_q;
  logic [HYST_W-1:0] idle_hyst_q;
  logic err_clear_q;
  logic resume_valid_q;
  logic [STALL_TAG_W-1:0] resume_tag_q;
  logic resume_retry_q;
  logic irq_q;

  logic [QUEUE_IDX_W-1:0] cq_mask;
  logic [QUEUE_IDX_W-1:0] fq_mask;
  logic [QUEUE_IDX_W-1:0] pq_mask;
  logic cq_config_open;
  logic fq_config_open;
  logic pq_config_open;

  assign cq_mask = ~({QUEUE_IDX_W{1'b1}} << cq_size_q);
  assign fq_mask = ~({QUEUE_IDX_W{1'b1}} << fq_size_q);
  assign pq_mask = ~({QUEUE_IDX_W{1'b1}} << pq_size_q);
  assign cq_config_open = !cq_enable_q && !cq.busy;
  assign fq_config_open = !fq_enable_q && !fq.busy;
  assign pq_config_open = !pq_enable_q && !pq.busy;

  // counters
  logic [NUM_COUNTERS-1:0][1:0] perf_inc;
  logic [NUM_COUNTERS-1:0] perf_clear;
  logic [NUM_COUNTERS-1:0][APB_DATA_W-1:0] perf_count;
  logic [PERF_SLOTS-1:0][APB_DATA_W-1:0] perf_slots;
  logic perf_hit;
  logic [PERF_INDEX_W-1:0] perf_index;

  // the per-port counters add up to two events a cycle, the others one
  always_comb begin
    perf_inc = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      perf_inc[p] = 2'(perf.xlate[0][p]) + 2'(perf.xlate[1][p]);
      perf_inc[NUM_PORTS+p] = 2'(perf.utlb_hit[0][p]) + 2'(perf.utlb_hit[1][p]);
    end
    perf_inc[2*NUM_PORTS+0] = 2'(perf.tlb_lookup);
    perf_inc[2*NUM_PORTS+1] = 2'(perf.tlb_hit);
    perf_inc[2*NUM_PORTS+2] = 2'(perf.tlb_sram_read);
    perf_inc[2*NUM_PORTS+3] = 2'(perf.walk_start);
    perf_inc[2*NUM_PORTS+4] = 2'(perf.walk_read);
    perf_inc[2*NUM_PORTS+5] = 2'(perf.fault_record);
    perf_inc[2*NUM_PORTS+6] = 2'(perf.gated_idle);
    perf_inc[2*NUM_PORTS+7] = 2'(perf.prq_record);
    perf_inc[2*NUM_PORTS+8] = 2'(perf.prq_auto);
  end

  assign perf_index = offset[PERF_INDEX_W+1:2];
  assign perf_hit = (offset[APB_ADDR_W-1:7] == OFF_PERF_BASE[APB_ADDR_W-1:7]) &&
      (32'(perf_index) < NUM_COUNTERS);

  // Counter clears are decoded in the setup phase, where APB already holds the address, the
  // write data and the strobes, so that the late address of the access phase reaches no counter.
  logic [NUM_COUNTERS-1:0] perf_clear_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      perf_clear_q <= '0;
    end else if (apb.psel && !apb.penable) begin
      perf_clear_q <= NUM_COUNTERS'(write && perf_hit && (apb.pstrb == 4'b1111)) << perf_index;
    end
  end

  assign perf_clear = access ? perf_clear_q : '0;

  lgn_regs_counters #(
      .NUM_COUNTERS(NUM_COUNTERS),
      .COUNTER_W   (APB_DATA_W)
  ) u_counters (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (perf_inc),
      .clear_i(perf_clear),
      .count_o(perf_count)
  );

  // the counter read-out is padded with zero to every value of the index
  assign perf_slots = (PERF_SLOTS * APB_DATA_W)'(perf_count);

  // decode and read mux
  always_comb begin
    decode_hit = 1'b1;
    decode_ro  = 1'b0;
    read_data  = '0;
    case (offset)
      OFF_ID: begin
        read_data = ID_VALUE;
        decode_ro = 1'b1;
      end
      OFF_CAP: begin
        read_data = CAP_VALUE;
        decode_ro = 1'b1;
      end
      OFF_CTRL: read_data = {26'd0, pf_dist_q, 2'd0, dir_mode_q};
      OFF_VERSION: begin
        read_data = VERSION_VALUE;
        decode_ro = 1'b1;
      end
      OFF_DDT_BASE_LO: read_data = {ddt_base_lo_q, 13'd0};
      OFF_DDT_BASE_HI: read_data = 32'(ddt_base_hi_q);
      OFF_CQ_BASE_LO: read_data = {cq_base_lo_q, 12'd0};
      OFF_CQ_BASE_HI: read_data = 32'(cq_base_hi_q);
      OFF_CQ_SIZE: read_data = 32'(cq_size_q);
      OFF_CQ_HEAD: begin
        read_data = 32'(cq.head);
        decode_ro = 1'b1;
      end
      OFF_CQ_TAIL: read_data = 32'(cq_tail_q & cq_mask);
      OFF_CQ_CTRL: read_data = 32'(cq_enable_q);
      OFF_CQ_STATUS: begin
        read_data = {21'd0, cq_prgr_full_q, cq.pin_status, cq.err_code, 2'd0, cq.err, cq.busy};
      end
      OFF_FQ_BASE_LO: read_data = {fq_base_lo_q, 12'd0};
      OFF_FQ_BASE_HI: read_data = 32'(fq_base_hi_q);
      OFF_FQ_SIZE: read_data = 32'(fq_size_q);
      OFF_FQ_HEAD: read_data = 32'(fq_head_q & fq_mask);
      OFF_FQ_TAIL: begin
        read_data = 32'(fq.tail);
        decode_ro = 1'b1;
      end
      OFF_FQ_CTRL: read_data = {30'd0, fq_msi_q, fq_enable_q};
      OFF_FQ_STATUS: read_data = {30'd0, fq_werr_q, fq_ovf_q};
      OFF_IRQ_STATUS: read_data = 32'(irq_status_q);
      OFF_IRQ_ENABLE: read_data = 32'(irq_enable_q);
      OFF_FQ_MSI_ADDR_LO: read_data = {msi_addr_lo_q, 2'd0};
      OFF_FQ_MSI_ADDR_HI: read_data = 32'(msi_addr_hi_q);
      OFF_FQ_MSI_DATA: read_data = msi_data_q;
      OFF_PWR_CTRL: read_data = {16'd0, idle_hyst_q, 7'd0, qmode_q};
      OFF_PWR_STATUS: begin
        read_data = 32'(quiesced_i);
        decode_ro = 1'b1;
      end
      OFF_RESUME: read_data = '0;
      OFF_PQ_BASE_LO: read_data = {pq_base_lo_q, 12'd0};
      OFF_PQ_BASE_HI: read_data = 32'(pq_base_hi_q);
      OFF_PQ_SIZE: read_data = 32'(pq_size_q);
      OFF_PQ_HEAD: read_data = 32'(pq_head_q & pq_mask);
      OFF_PQ_TAIL: begin
        read_data = 32'(pq.tail);
        decode_ro = 1'b1;
      end
      OFF_PQ_CTRL: read_data = {30'd0, pq_msi_q, pq_enable_q};
      OFF_PQ_STATUS: read_data = {29'd0, pq.busy, pq_werr_q, pq_ovf_q};
      OFF_PQ_MSI_ADDR_LO: read_data = {pq_msi_addr_lo_q, 2'd0};
      OFF_PQ_MSI_ADDR_HI: read_data = 32'(pq_msi_addr_hi_q);
      OFF_PQ_MSI_DATA: read_data = pq_msi_data_q;
      default: begin
        if (perf_hit) begin
          read_data = perf_slots[perf_index];
        end else begin
          decode_hit = 1'b0;
        end
      end
    endcase
  end

  assign access_error = !decode_hit || (write && (decode_ro || apb.pstrb != 4'b1111));
  assign write_ok = access && write && !access_error;

  assign apb.pready = access;
  assign apb.pslverr = access && access_error;
  assign apb.prdata = (access && !write && !access_error) ? read_data : '0;

  // writable registers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dir_mode_q <= DIR_OFF;
      pf_dist_q <= PF_DIST_W'(1);
      ddt_base_lo_q <= '0;
      ddt_base_hi_q <= '0;
      cq_base_lo_q <= '0;
      cq_base_hi_q <= '0;
      cq_size_q <= '0;
      cq_tail_q <= '0;
      cq_enable_q <= 1'b0;
      fq_base_lo_q <= '0;
      fq_base_hi_q <= '0;
      fq_size_q <= '0;
      fq_head_q <= '0;
      fq_enable_q <= 1'b0;
      fq_msi_q <= 1'b0;
      irq_enable_q <= '0;
      msi_addr_lo_q <= '0;
      msi_addr_hi_q <= '0;
      msi_data_q <= '0;
      qmode_q <= 1'b0;
      idle_hyst_q <= IDLE_HYST_RESET;
      pq_base_lo_q <= '0;
      pq_base_hi_q <= '0;
      pq_size_q <= '0;
      pq_head_q <= '0;
      pq_enable_q <= 1'b0;
      pq_msi_q <= 1'b0;
      pq_msi_addr_lo_q <= '0;
      pq_msi_addr_hi_q <= '0;
      pq_msi_data_q <= '0;
    end else if (write_ok) begin
      case (offset)
        OFF_CTRL: begin
          if (wdata[1:0] != FIELD_RESERVED) begin
            dir_mode_q <= dir_mode_e'(wdata[1:0]);
          end
          if (wdata[5:4] != FIELD_RESERVED) begin
            pf_dist_q <= wdata[5:4];
          end
        end
        OFF_DDT_BASE_LO: ddt_base_lo_q <= wdata[31:13];
        OFF_DDT_BASE_HI: ddt_base_hi_q <= wdata[HI_ADDR_W-1:0];
        OFF_CQ_BASE_LO: if (cq_config_open) cq_base_lo_q <= wdata[31:12];
        OFF_CQ_BASE_HI: if (cq_config_open) cq_base_hi_q <= wdata[HI_ADDR_W-1:0];
        OFF_CQ_SIZE: begin
          if (cq_config_open && wdata[QUEUE_SIZE_W-1:0] <= QUEUE_SIZE_W'(QUEUE_SIZE_MAX)) begin
            cq_size_q <= wdata[QUEUE_SIZE_W-1:0];
          end
        end
        OFF_CQ_TAIL: cq_tail_q <= wdata[QUEUE_IDX_W-1:0] & cq_mask;
        OFF_CQ_CTRL: cq_enable_q <= wdata[0];
        OFF_FQ_BASE_LO: if (fq_config_open) fq_base_lo_q <= wdata[31:12];
        OFF_FQ_BASE_HI: if (fq_config_open) fq_base_hi_q <= wdata[HI_ADDR_W-1:0];
        OFF_FQ_SIZE: begin
          if (fq_config_open && wdata[QUEUE_SIZE_W-1:0] <= QUEUE_SIZE_W'(QUEUE_SIZE_MAX)) begin
            fq_size_q <= wdata[QUEUE_SIZE_W-1:0];
          end
        end
        OFF_FQ_HEAD: fq_head_q <= wdata[QUEUE_IDX_W-1:0] & fq_mask;
        OFF_FQ_CTRL: begin
          fq_enable_q <= wdata[0];
          fq_msi_q <= wdata[1];
        end
        OFF_IRQ_ENABLE: irq_enable_q <= wdata[IRQ_W-1:0];
        OFF_FQ_MSI_ADDR_LO: msi_addr_lo_q <= wdata[31:2];
        OFF_FQ_MSI_ADDR_HI: msi_addr_hi_q <= wdata[HI_ADDR_W-1:0];
        OFF_FQ_MSI_DATA: msi_data_q <= wdata;
        OFF_PWR_CTRL: begin
          qmode_q <= wdata[0];
          idle_hyst_q <= wdata[15:8];
        end
        OFF_PQ_BASE_LO: if (pq_config_open) pq_base_lo_q <= wdata[31:12];
        OFF_PQ_BASE_HI: if (pq_config_open) pq_base_hi_q <= wdata[HI_ADDR_W-1:0];
        OFF_PQ_SIZE: begin
          if (pq_config_open && wdata[QUEUE_SIZE_W-1:0] <= QUEUE_SIZE_W'(QUEUE_SIZE_MAX)) begin
            pq_size_q <= wdata[QUEUE_SIZE_W-1:0];
          end
        end
        OFF_PQ_HEAD: pq_head_q <= wdata[QUEUE_IDX_W-1:0] & pq_mask;
        OFF_PQ_CTRL: begin
          pq_enable_q <= wdata[0];
          pq_msi_q <= wdata[1];
        end
        OFF_PQ_MSI_ADDR_LO: pq_msi_addr_lo_q <= wdata[31:2];
        OFF_PQ_MSI_ADDR_HI: pq_msi_addr_hi_q <= wdata[HI_ADDR_W-1:0];
        OFF_PQ_MSI_DATA: pq_msi_data_q <= wdata;
        default: ;
      endcase
    end
  end

  // sticky status, an event in the cycle of its clear keeps the bit set
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [1:0] fq_status_clear;
  logic [1:0] pq_status_clear;
  logic prgr_full_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_SYNC] = cq.sync_irq;
    irq_set[IRQ_CQ_ERR] = cq.err_irq;
    irq_set[IRQ_FAULT] = fq.record_written;
    irq_set[IRQ_FQ_OVF] = fq.overflow;
    irq_set[IRQ_FQ_WERR] = fq.write_error || fq.msi_error;
    irq_set[IRQ_PRQ] = pq.record_written;
    irq_set[IRQ_PQ_OVF] = pq.overflow;
    irq_set[IRQ_PQ_WERR] = pq.write_error || pq.msi_error;
    irq_set[IRQ_PRGR_FULL] = cq.prgr_full;
  end

  assign irq_clear = (write_ok && offset == OFF_IRQ_STATUS) ? wdata[IRQ_W-1:0] : '0;
  assign fq_status_clear = (write_ok && offset == OFF_FQ_STATUS) ? wdata[1:0] : '0;
  assign pq_status_clear = (write_ok && offset == OFF_PQ_STATUS) ? wdata[1:0] : '0;
  assign prgr_full_clear = write_ok && (offset == OFF_CQ_STATUS) && wdata[CQ_STATUS_PRGR_FULL];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      fq_ovf_q <= 1'b0;
      fq_werr_q <= 1'b0;
      pq_ovf_q <= 1'b0;
      pq_werr_q <= 1'b0;
      cq_prgr_full_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      fq_ovf_q <= (fq_ovf_q && !fq_status_clear[0]) || fq.overflow;
      fq_werr_q <= (fq_werr_q && !fq_status_clear[1]) || fq.write_error || fq.msi_error;
      pq_ovf_q <= (pq_ovf_q && !pq_status_clear[0]) || pq.overflow;
      pq_werr_q <= (pq_werr_q && !pq_status_clear[1]) || pq.write_error || pq.msi_error;
      cq_prgr_full_q <= (cq_prgr_full_q && !prgr_full_clear) || cq.prgr_full;
    end
  end

  // command queue pulses
  logic resume_write;
  logic drop_held_q;
  logic [STALL_TAG_W-1:0] drop_tag_q;

  assign resume_write = write_ok && (offset == OFF_RESUME);

  // a stalled owner of a lost record is terminated like a RESUME with RETRY=0, one cycle late
  // when it meets a RESUME register write
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_clear_q <= 1'b0;
      resume_valid_q <= 1'b0;
      resume_tag_q <= '0;
      resume_retry_q <= 1'b0;
      drop_held_q <= 1'b0;
      drop_tag_q <= '0;
    end else begin
      err_clear_q <= write_ok && (offset == OFF_CQ_STATUS) && wdata[1];
      resume_valid_q <= resume_write || drop_held_q || fq.stall_drop;
      drop_held_q <= fq.stall_drop && (resume_write || drop_held_q);
      if (fq.stall_drop) begin
        drop_tag_q <= fq.stall_drop_tag;
      end
      if (resume_write) begin
        resume_tag_q   <= wdata[13:8];
        resume_retry_q <= wdata[0];
      end else if (drop_held_q) begin
        resume_tag_q   <= drop_tag_q;
        resume_retry_q <= 1'b0;
      end else if (fq.stall_drop) begin
        resume_tag_q   <= fq.stall_drop_tag;
        resume_retry_q <= 1'b0;
      end
    end
  end

  // fault MSI on each rise of the enabled fault-queue bits while FQ_CTRL.MSI is set
  logic msi_armed;
  logic msi_armed_q;
  logic msi_blocked_q;

  assign msi_armed = fq_msi_q && |(irq_status_q & irq_enable_q & IRQ_FQ_BITS);

  // A failed fault MSI blocks the next one until software has cleared the enabled bits. Without
  // this, the FQ_WERR that the error sets would rise again after an earlier clear and send
  // another MSI to the failing address.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      msi_armed_q   <= 1'b0;
      msi_blocked_q <= 1'b0;
    end else begin
      msi_armed_q   <= msi_armed;
      msi_blocked_q <= fq.msi_error || (msi_blocked_q && msi_armed);
    end
  end

  // page-request MSI, the same rule on bits 5 to 7 under PQ_CTRL.MSI
  logic pq_msi_armed;
  logic pq_msi_armed_q;
  logic pq_msi_blocked_q;

  assign pq_msi_armed = pq_msi_q && |(irq_status_q & irq_enable_q & IRQ_PQ_BITS);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pq_msi_armed_q   <= 1'b0;
      pq_msi_blocked_q <= 1'b0;
    end else begin
      pq_msi_armed_q   <= pq_msi_armed;
      pq_msi_blocked_q <= pq.msi_error || (pq_msi_blocked_q && pq_msi_armed);
    end
  end

  // interrupt line, queue bits go by MSI when their queue's MSI bit is set
  logic [IRQ_W-1:0] irq_line_mask;

  assign irq_line_mask = (fq_msi_q ? ~IRQ_FQ_BITS : '1) & (pq_msi_q ? ~IRQ_PQ_BITS : '1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q & irq_line_mask);
    end
  end

  assign irq_o = irq_q;

  // configuration outputs
  assign cfg.cfg.dir_mode = dir_mode_q;
  assign cfg.cfg.ddt_ppn = {ddt_base_hi_q, ddt_base_lo_q, 1'b0};
  assign cfg.cfg.pf_dist = pf_dist_q;
  assign cfg.cfg.quiesce_invalidate = qmode_q;
  assign cfg.cfg.idle_hyst = idle_hyst_q;

  assign cq.base_ppn = {cq_base_hi_q, cq_base_lo_q};
  assign cq.size_log2 = cq_size_q;
  assign cq.tail = cq_tail_q & cq_mask;
  assign cq.enable = cq_enable_q;
  assign cq.err_clear = err_clear_q;
  assign cq.resume_valid = resume_valid_q;
  assign cq.resume_tag = resume_tag_q;
  assign cq.resume_retry = resume_retry_q;

  assign fq.base_ppn = {fq_base_hi_q, fq_base_lo_q};
  assign fq.size_log2 = fq_size_q;
  assign fq.head = fq_head_q & fq_mask;
  assign fq.enable = fq_enable_q;
  assign fq.msi_enable = fq_msi_q;
  assign fq.msi_addr = {msi_addr_hi_q, msi_addr_lo_q, 2'b00};
  assign fq.msi_data = msi_data_q;
  assign fq.msi_send = msi_armed && !msi_armed_q && !msi_blocked_q;

  assign pq.base_ppn = {pq_base_hi_q, pq_base_lo_q};
  assign pq.size_log2 = pq_size_q;
  assign pq.head = pq_head_q & pq_mask;
  assign pq.enable = pq_enable_q;
  assign pq.werr = pq_werr_q;
  assign pq.msi_enable = pq_msi_q;
  assign pq.msi_addr = {pq_msi_addr_hi_q, pq_msi_addr_lo_q, 2'b00};
  assign pq.msi_data = pq_msi_data_q;
  assign pq.msi_send = pq_msi_armed && !pq_msi_armed_q && !pq_msi_blocked_q;

endmodule
