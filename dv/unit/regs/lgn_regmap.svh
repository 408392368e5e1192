// written by regmap.py --sv; check_header.py keeps it in step
localparam int unsigned REGMAP_COUNT = 55;
localparam int unsigned ACC_RO = 0;
localparam int unsigned ACC_RW = 1;
localparam int unsigned ACC_W1C = 2;
localparam int unsigned ACC_RO_W1C = 3;
localparam int unsigned ACC_WO = 4;
localparam int unsigned ACC_RC = 5;
typedef struct {
  string name;
  int unsigned offset;
  int unsigned access;
  logic [31:0] reset;
  logic [31:0] mask;
} regmap_entry_t;
regmap_entry_t regmap[REGMAP_COUNT] = '{
    '{name: "ID", offset: 'h000, access: 0, reset: 32'h4C474E01, mask: 32'hFFFFFFFF},
    '{name: "CAP", offset: 'h004, access: 0, reset: 32'h000803F4, mask: 32'h000F03FF},
    '{name: "CTRL", offset: 'h008, access: 1, reset: 32'h00000010, mask: 32'h00000033},
    '{name: "VERSION", offset: 'h00C, access: 0, reset: 32'h00000101, mask: 32'h0000FFFF},
    '{name: "DDT_BASE_LO", offset: 'h010, access: 1, reset: 32'h00000000, mask: 32'hFFFFE000},
    '{name: "DDT_BASE_HI", offset: 'h014, access: 1, reset: 32'h00000000, mask: 32'h0000FFFF},
    '{name: "CQ_BASE_LO", offset: 'h020, access: 1, reset: 32'h00000000, mask: 32'hFFFFF000},
    '{name: "CQ_BASE_HI", offset: 'h024, access: 1, reset: 32'h00000000, mask: 32'h0000FFFF},
    '{name: "CQ_SIZE", offset: 'h028, access: 1, reset: 32'h00000000, mask: 32'h0000000F},
    '{name: "CQ_HEAD", offset: 'h02C, access: 0, reset: 32'h00000000, mask: 32'h00000FFF},
    '{name: "CQ_TAIL", offset: 'h030, access: 1, reset: 32'h00000000, mask: 32'h00000FFF},
    '{name: "CQ_CTRL", offset: 'h034, access: 1, reset: 32'h00000000, mask: 32'h00000001},
    '{name: "CQ_STATUS", offset: 'h038, access: 3, reset: 32'h00000000, mask: 32'h000007F3},
    '{name: "FQ_BASE_LO", offset: 'h040, access: 1, reset: 32'h00000000, mask: 32'hFFFFF000},
    '{name: "FQ_BASE_HI", offset: 'h044, access: 1, reset: 32'h00000000, mask: 32'h0000FFFF},
    '{name: "FQ_SIZE", offset: 'h048, access: 1, reset: 32'h00000000, mask: 32'h0000000F},
    '{name: "FQ_HEAD", offset: 'h04C, access: 1, reset: 32'h00000000, mask: 32'h00000FFF},
    '{name: "FQ_TAIL", offset: 'h050, access: 0, reset: 32'h00000000, mask: 32'h00000FFF},
    '{name: "FQ_CTRL", offset: 'h054, access: 1, reset: 32'h00000000, mask: 32'h00000003},
    '{name: "FQ_STATUS", offset: 'h058, access: 2, reset: 32'h00000000, mask: 32'h00000003},
    '{name: "IRQ_STATUS", offset: 'h060, access: 2, reset: 32'h00000000, mask: 32'h000001FF},
    '{name: "IRQ_ENABLE", offset: 'h064, access: 1, reset: 32'h00000000, mask: 32'h000001FF},
    '{name: "FQ_MSI_ADDR_LO", offset: 'h068, access: 1, reset: 32'h00000000, mask: 32'hFFFFFFFC},
    '{name: "FQ_MSI_ADDR_HI", offset: 'h06C, access: 1, reset: 32'h00000000, mask: 32'h0000FFFF},
    '{name: "FQ_MSI_DATA", offset: 'h070, access: 1, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PWR_CTRL", offset: 'h080, access: 1, reset: 32'h00001000, mask: 32'h0000FF01},
    '{name: "PWR_STATUS", offset: 'h084, access: 0, reset: 32'h00000000, mask: 32'h00000001},
    '{name: "RESUME", offset: 'h088, access: 4, reset: 32'h00000000, mask: 32'h00003F01},
    '{name: "PQ_BASE_LO", offset: 'h090, access: 1, reset: 32'h00000000, mask: 32'hFFFFF000},
    '{name: "PQ_BASE_HI", offset: 'h094, access: 1, reset: 32'h00000000, mask: 32'h0000FFFF},
    '{name: "PQ_SIZE", offset: 'h098, access: 1, reset: 32'h00000000, mask: 32'h0000000F},
    '{name: "PQ_HEAD", offset: 'h09C, access: 1, reset: 32'h00000000, mask: 32'h00000FFF},
    '{name: "PQ_TAIL", offset: 'h0A0, access: 0, reset: 32'h00000000, mask: 32'h00000FFF},
    '{name: "PQ_CTRL", offset: 'h0A4, access: 1, reset: 32'h00000000, mask: 32'h00000003},
    '{name: "PQ_STATUS", offset: 'h0A8, access: 3, reset: 32'h00000000, mask: 32'h00000007},
    '{name: "PQ_MSI_ADDR_LO", offset: 'h0AC, access: 1, reset: 32'h00000000, mask: 32'hFFFFFFFC},
    '{name: "PQ_MSI_ADDR_HI", offset: 'h0B0, access: 1, reset: 32'h00000000, mask: 32'h0000FFFF},
    '{name: "PQ_MSI_DATA", offset: 'h0B4, access: 1, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_XLATE_P0", offset: 'h100, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_XLATE_P1", offset: 'h104, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_XLATE_P2", offset: 'h108, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_XLATE_P3", offset: 'h10C, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_UTLB_HIT_P0", offset: 'h110, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_UTLB_HIT_P1", offset: 'h114, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_UTLB_HIT_P2", offset: 'h118, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_UTLB_HIT_P3", offset: 'h11C, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_TLB_LOOKUP", offset: 'h120, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_TLB_HIT", offset: 'h124, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_TLB_SRAM_READ", offset: 'h128, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_WALK_START", offset: 'h12C, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_WALK_READ", offset: 'h130, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_FAULT_RECORD", offset: 'h134, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_IDLE_GATED", offset: 'h138, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_PRQ_RECORD", offset: 'h13C, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF},
    '{name: "PERF_PRQ_AUTO", offset: 'h140, access: 5, reset: 32'h00000000, mask: 32'hFFFFFFFF}
};
