package lgn_pkg;

  // ports and buses
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned ID_W = 8;
  localparam int unsigned VA_W = 64;
  localparam int unsigned PA_W = 48;
  localparam int unsigned GPA_W = 50;
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned PPN_W = PA_W - PAGE_W;
  localparam int unsigned GPPN_W = GPA_W - PAGE_W;
  localparam int unsigned VPN_W = VA_W - PAGE_W;
  localparam int unsigned TAG_VPN_W = GPPN_W;
  localparam int unsigned UP_DATA_W = 128;
  localparam int unsigned UP_STRB_W = UP_DATA_W / 8;
  localparam int unsigned USER_W = 36;
  localparam int unsigned LEN_W = 8;
  localparam int unsigned DID_W = 16;
  localparam int unsigned PID_W = 20;
  localparam int unsigned VMID_W = 16;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned PID_LSB = 16;

  // walker port
  localparam int unsigned MEM_DATA_W = 64;
  localparam int unsigned MEM_STRB_W = MEM_DATA_W / 8;
  localparam int unsigned MEM_ID_W = 4;
  localparam int unsigned MEM_RD_BEATS = 8;
  localparam int unsigned MEM_RD_BEAT_W = 3;
  localparam int unsigned MEM_WR_BEATS = 4;
  localparam int unsigned MEM_WR_BEAT_W = 2;
  localparam int unsigned MEM_TAG_W = 3;
  localparam logic [5:0] ATOP_COMPARE = 6'b110001;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;
  localparam logic [2:0] AXI_SIZE_4B = 3'b010;
  localparam logic [2:0] AXI_SIZE_8B = 3'b011;
  localparam logic [3:0] MEM_AXCACHE = 4'b0010;
  localparam logic [2:0] MEM_AXPROT = 3'b011;

  // register port
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned VERSION_FIELD_W = 8;
  localparam logic [VERSION_FIELD_W-1:0] VERSION_MAJOR = 8'd1;
  localparam logic [VERSION_FIELD_W-1:0] VERSION_MINOR = 8'd1;

  // translation buffer unit
  localparam int unsigned UTLB_ENTRIES = 32;
  localparam int unsigned MB_DEPTH = 16;
  localparam int unsigned MB_IDX_W = 4;
  localparam int unsigned DS_OUTSTANDING = 32;
  localparam int unsigned STALL_TAG_W = PORT_W + MB_IDX_W;
  localparam int unsigned PF_DIST_W = 2;

  // central path
  localparam int unsigned PORT_CREDITS = 4;
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned CMDQ_CREDITS = 1;
  localparam int unsigned PRQ_CREDITS = 1;
  localparam int unsigned CTX_ENTRIES = 16;
  localparam int unsigned CTX_IDX_W = 4;
  localparam int unsigned CTX_MB_DEPTH = NUM_PORTS * PORT_CREDITS + CMDQ_CREDITS + PRQ_CREDITS;
  localparam int unsigned DDT_LEAF_INDEX_W = 6;
  localparam int unsigned CTX_BYTES = 64;
  localparam int unsigned PT_ENTRY_BYTES = 16;
  localparam int unsigned PT_SIZE_MAX = 20;

  // main TLB
  localparam int unsigned TLB_SETS = 512;
  localparam int unsigned TLB_SET_W = 9;
  localparam int unsigned TLB_WAYS = 4;
  localparam int unsigned TLB_WAY_W = 2;
  localparam int unsigned TLB_ROW_W = 128;
  localparam int unsigned TLB_MACRO_DEPTH = 256;
  localparam int unsigned TLB_FILLQ_DEPTH = 8;
  localparam int unsigned TLB_PIN_WAYS_MAX = 2;
  localparam int unsigned SP_ENTRIES = 16;
  localparam int unsigned SP_PIN_MAX = 8;
  localparam int unsigned TLB_REPLACE_IDX_W = 4;
  localparam int unsigned SCAN_MIN_PERIOD = 4;

  // walk cache and walker
  localparam int unsigned WC_ENTRIES = 16;
  localparam int unsigned WALK_SLOTS = 8;
  localparam int unsigned WALK_SLOT_W = 3;
  localparam int unsigned WALK_MAX_READS = 24;
  localparam int unsigned WALK_QUEUE_DEPTH = NUM_PORTS * MB_DEPTH + CMDQ_CREDITS;

  // queues in memory
  localparam int unsigned QUEUE_IDX_W = 12;
  localparam int unsigned QUEUE_SIZE_W = 4;
  localparam int unsigned QUEUE_SIZE_MAX = 12;
  localparam int unsigned RESUME_WINDOW = 8;
  localparam int unsigned MSI_DATA_W = 32;

  // page requests
  localparam int unsigned PRG_INDEX_W = 9;
  localparam int unsigned PRG_CODE_W = 4;
  localparam int unsigned PRQ_RSP_DEPTH = 2;
  localparam int unsigned PRQ_REC_DEPTH = NUM_PORTS;
  localparam int unsigned PRQ_RECORD_BEATS = 4;

  // power
  localparam int unsigned HYST_W = 8;
  // Every enable stays on this many cycles once rst_ni is high and once the Q-channel hold ends.
  // One covers the edge that ends reset, at which the TBU's run flop and the page-request unit's
  // ready flops leave their reset values. No flop of an idle unit has to change later, or at the
  // end of a hold.
  localparam int unsigned WAKE_CYCLES = 1;
  localparam int unsigned WAKE_W = $clog2(WAKE_CYCLES + 1);

  // requesters on the walker port (ARID/AWID)
  // the command queue's ID also carries SYNC MSIs, the fault queue's its MSIs
  localparam logic [MEM_ID_W-1:0] MEM_ID_CTX = 4'd8;
  localparam logic [MEM_ID_W-1:0] MEM_ID_CMDQ = 4'd9;
  localparam logic [MEM_ID_W-1:0] MEM_ID_FLTQ = 4'd10;
  localparam logic [MEM_ID_W-1:0] MEM_ID_PRQ = 4'd11;

  typedef enum logic [1:0] {
    DIR_OFF       = 2'd0,
    DIR_BARE      = 2'd1,
    DIR_TWO_LEVEL = 2'd2
  } dir_mode_e;

  typedef enum logic [2:0] {
    MODE_FAULT_ALL = 3'd0,
    MODE_BYPASS    = 3'd1,
    MODE_S1        = 3'd2,
    MODE_S2        = 3'd3,
    MODE_NESTED    = 3'd4
  } ctx_mode_e;

  typedef enum logic {
    S1_SV39 = 1'b0,
    S1_SV48 = 1'b1
  } s1_fmt_e;

  typedef enum logic {
    S2_SV39X4 = 1'b0,
    S2_SV48X4 = 1'b1
  } s2_fmt_e;

  typedef enum logic [1:0] {
    PAGE_4K   = 2'd0,
    PAGE_2M   = 2'd1,
    PAGE_1G   = 2'd2,
    PAGE_512G = 2'd3
  } page_size_e;

  typedef enum logic [1:0] {
    KIND_S1     = 2'd0,
    KIND_S2     = 2'd1,
    KIND_NESTED = 2'd2,
    KIND_BYPASS = 2'd3
  } xlate_kind_e;

  typedef enum logic [7:0] {
    CAUSE_NONE             = 8'h00,
    CAUSE_DDT_INVALID      = 8'h01,
    CAUSE_CTX_INVALID      = 8'h02,
    CAUSE_CTX_MISCONFIG    = 8'h03,
    CAUSE_PT_INVALID       = 8'h04,
    CAUSE_DIR_ACCESS       = 8'h05,
    CAUSE_FAULT_ALL        = 8'h06,
    CAUSE_S1_PAGE_FAULT    = 8'h10,
    CAUSE_GUEST_PAGE_FAULT = 8'h11,
    CAUSE_ACCESS_FAULT     = 8'h12
  } fault_cause_e;

  typedef enum logic [7:0] {
    OP_INVAL_VA   = 8'h01,
    OP_INVAL_GPA  = 8'h02,
    OP_INVAL_ASID = 8'h03,
    OP_INVAL_VMID = 8'h04,
    OP_INVAL_CTX  = 8'h05,
    OP_INVAL_ALL  = 8'h06,
    OP_PIN        = 8'h07,
    OP_RESUME     = 8'h08,
    OP_SYNC       = 8'h09,
    OP_PRGR       = 8'h0A
  } cmd_opcode_e;

  // page response codes
  typedef enum logic [PRG_CODE_W-1:0] {
    PRG_SUCCESS = 4'd0,
    PRG_INVALID = 4'd1,
    PRG_FAILURE = 4'd15
  } prg_code_e;

  typedef enum logic [3:0] {
    CQ_ERR_NONE    = 4'd0,
    CQ_ERR_ILLEGAL = 4'd1,
    CQ_ERR_FETCH   = 4'd2,
    CQ_ERR_MSI     = 4'd3
  } cq_err_e;

  typedef enum logic [1:0] {
    PIN_OK    = 2'd0,
    PIN_LIMIT = 2'd1,
    PIN_FAULT = 2'd2
  } pin_status_e;

  typedef enum logic [2:0] {
    INV_VA   = 3'd0,
    INV_GPA  = 3'd1,
    INV_ASID = 3'd2,
    INV_VMID = 3'd3,
    INV_CTX  = 3'd4,
    INV_ALL  = 3'd5
  } inval_scope_e;

  // outcome of a translation in the central path
  typedef enum logic [1:0] {
    XS_OK        = 2'd0,
    XS_FAULT     = 2'd1,
    XS_TERMINATE = 2'd2,
    XS_PIN_LIMIT = 2'd3
  } xlate_status_e;

  // outcome delivered to a translation buffer unit
  typedef enum logic [1:0] {
    TBU_OK        = 2'd0,
    TBU_TERMINATE = 2'd1,
    TBU_STALL     = 2'd2,
    TBU_PAGE_REQ  = 2'd3
  } tbu_status_e;

  typedef enum logic [1:0] {
    TRSP_XLATE  = 2'd0,
    TRSP_INVAL  = 2'd1,
    TRSP_FLIP   = 2'd2,
    TRSP_RESUME = 2'd3
  } tbu_rsp_kind_e;

  typedef enum logic {
    CRSP_XLATE = 1'b0,
    CRSP_INVAL = 1'b1
  } crsp_kind_e;

  typedef enum logic {
    POP_REQ   = 1'b0,
    POP_INVAL = 1'b1
  } pipe_op_kind_e;

  typedef enum logic {
    COP_INVAL = 1'b0,
    COP_PIN   = 1'b1
  } cmd_op_kind_e;

  typedef enum logic {
    MARK_FLIP   = 1'b0,
    MARK_RESUME = 1'b1
  } marker_kind_e;

  // clock-gated units, index into the enable vector
  typedef enum logic [3:0] {
    GU_TBU0 = 4'd0,
    GU_TBU1 = 4'd1,
    GU_TBU2 = 4'd2,
    GU_TBU3 = 4'd3,
    GU_ARB  = 4'd4,
    GU_CTX  = 4'd5,
    GU_TLB  = 4'd6,
    GU_WC   = 4'd7,
    GU_PTW  = 4'd8,
    GU_CMDQ = 4'd9,
    GU_FLTQ = 4'd10,
    GU_MEM  = 4'd11,
    GU_PRQ  = 4'd12
  } gated_unit_e;
  localparam int unsigned NUM_GATED = 13;

  typedef struct packed {
    logic write;
    logic exec;
    logic priv;
  } access_t;

  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic u;
  } perm_t;

  // memory formats
  typedef struct packed {
    logic [17:0] reserved_hi;
    logic [PPN_W-1:0] ppn;
    logic [8:0] reserved_lo;
    logic valid;
  } ddt_l1_entry_t;

  typedef struct packed {
    logic [14:0] reserved;
    logic pre;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
    logic [4:0] pt_size;
    logic sum;
    logic pide;
    logic suppress;
    logic stall;
    logic ade;
    logic s2_fmt;
    logic s1_fmt;
    logic [2:0] mode;
    logic valid;
  } dc_word0_t;

  typedef struct packed {
    logic [27:0] reserved;
    logic [PPN_W-1:0] ppn;
  } ppn_word_t;

  typedef struct packed {
    logic [31:0] reserved_hi;
    logic [ASID_W-1:0] asid;
    logic [14:0] reserved_lo;
    logic valid;
  } pt_word0_t;

  typedef struct packed {
    logic [9:0] reserved;
    logic [PPN_W+7:0] ppn;
    logic [1:0] rsw;
    logic d;
    logic a;
    logic g;
    logic u;
    logic x;
    logic w;
    logic r;
    logic v;
  } pte_t;

  typedef struct packed {
    logic [63:0] operand;
    logic [55:0] fields;
    logic [7:0]  opcode;
  } command_t;

  typedef struct packed {
    logic [63:0] reserved;
    logic [VPN_W-1:0] gpa_page;
    logic [11:0] gpa_zero;
    logic [VPN_W-1:0] iova_page;
    logic [11:0] iova_zero;
    logic [3:0] reserved_top;
    logic [PID_W-1:0] pid;
    logic [DID_W-1:0] did;
    logic [1:0] reserved_mid;
    logic [STALL_TAG_W-1:0] stall_tag;
    logic [1:0] reserved_flags;
    logic pide;
    logic stalled;
    logic s1_table;
    logic priv;
    logic exec;
    logic write;
    logic [7:0] cause;
  } fault_record_t;

  // decoded device context
  typedef struct packed {
    ctx_mode_e mode;
    s1_fmt_e s1_fmt;
    s2_fmt_e s2_fmt;
    logic ade;
    logic stall;
    logic suppress;
    logic sum;
    logic pide;
    logic pre;
    logic [VMID_W-1:0] vmid;
    logic [ASID_W-1:0] asid;
    logic [PPN_W-1:0] s1_root;
    logic [PPN_W-1:0] s2_root;
  } ctx_t;

  // size predictor and sticky size bits of one context-cache entry
  typedef struct packed {
    logic [CTX_IDX_W-1:0] idx;
    logic first_2m;
    logic seen_4k;
    logic seen_2m;
  } ctx_pred_t;

  typedef struct packed {
    logic prefetch;
    logic [MB_IDX_W-1:0] slot;
    logic [DID_W-1:0] did;
    logic [PID_W-1:0] pid;
    logic [VPN_W-1:0] vpn;
    access_t access;
  } tbu_req_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic pin;
    logic page_req;
    tbu_req_t req;
  } xreq_t;

  typedef struct packed {
    xlate_kind_e kind;
    logic [VMID_W-1:0] vmid;
    logic [ASID_W-1:0] asid;
    logic is_global;
    page_size_e size;
    page_size_e s1_size;
    logic [TAG_VPN_W-1:0] vpn;
    logic [PPN_W-1:0] ppn;
    perm_t perm;
    logic dirty;
  } tlb_entry_t;

  typedef struct packed {
    inval_scope_e scope;
    logic asid_valid;
    logic pid_valid;
    logic [VMID_W-1:0] vmid;
    logic [ASID_W-1:0] asid;
    logic [DID_W-1:0] did;
    logic [PID_W-1:0] pid;
    logic [TAG_VPN_W-1:0] vpn;
  } inval_t;

  typedef struct packed {
    cmd_op_kind_e kind;
    inval_t inval;
    xreq_t pin_req;
  } cmd_op_t;

  // context stage to main-TLB stage
  typedef struct packed {
    pipe_op_kind_e kind;
    xreq_t req;
    ctx_t ctx;
    ctx_pred_t pred;
    logic resolved;
    xlate_status_e status;
    fault_cause_e cause;
    logic stale;
    inval_t inval;
  } pipe_op_t;

  // the entry that a write's lookup matched and that failed only the D check, which the write's
  // fill overwrites so that no clean copy stays beside the dirty one
  typedef struct packed {
    logic valid;
    logic superpage;
    logic [TLB_REPLACE_IDX_W-1:0] index;
    logic pinned;
  } tlb_replace_t;

  // main-TLB miss to the walker
  typedef struct packed {
    xreq_t req;
    ctx_t ctx;
    logic [CTX_IDX_W-1:0] ctx_idx;
    logic stale;
    tlb_replace_t replace;
  } walk_req_t;

  // walker result written into the main TLB; pin is set when a fresh PIN waits on the walk
  typedef struct packed {
    tlb_entry_t entry;
    logic [CTX_IDX_W-1:0] ctx_idx;
    logic pin;
    tlb_replace_t replace;
  } tlb_fill_t;

  // answer in the central path, before the response router
  typedef struct packed {
    crsp_kind_e kind;
    xreq_t req;
    logic stale;
    xlate_status_e status;
    tlb_entry_t entry;
    fault_cause_e cause;
    logic s1_table;
    logic [VPN_W-1:0] gppn;
    logic ctx_stall;
    logic ctx_suppress;
    logic ctx_pide;
    logic ctx_pre;
    logic pin_done;
    inval_t inval;
  } crsp_t;

  // answer or marker delivered to one translation buffer unit
  typedef struct packed {
    tbu_rsp_kind_e kind;
    logic [MB_IDX_W-1:0] slot;
    logic stale;
    tbu_status_e status;
    tlb_entry_t entry;
    inval_t inval;
    logic resume_retry;
  } tbu_rsp_t;

  typedef struct packed {
    marker_kind_e kind;
    logic [PORT_W-1:0] port;
    logic [MB_IDX_W-1:0] slot;
    logic retry;
  } marker_t;

  typedef struct packed {
    fault_cause_e cause;
    access_t access;
    logic s1_table;
    logic stalled;
    logic pide;
    logic [STALL_TAG_W-1:0] stall_tag;
    logic [DID_W-1:0] did;
    logic [PID_W-1:0] pid;
    logic [VPN_W-1:0] iova_page;
    logic [VPN_W-1:0] gpa_page;
  } fault_rec_t;

  typedef struct packed {
    logic page_req;
    logic [PORT_W-1:0] port;
  } credit_t;

  // page request as taken from a port's channel
  typedef struct packed {
    logic [DID_W-1:0] did;
    logic [PID_W-1:0] pid;
    logic pid_valid;
    logic read;
    logic write;
    logic exec;
    logic priv;
    logic [VPN_W-1:0] page;
    logic [PRG_INDEX_W-1:0] group;
    logic last;
  } page_req_t;

  // page response as sent on a port's channel
  typedef struct packed {
    logic [DID_W-1:0] did;
    logic [PID_W-1:0] pid;
    logic pid_valid;
    logic [PRG_INDEX_W-1:0] group;
    logic [PRG_CODE_W-1:0] code;
  } page_rsp_t;

  // PRGR command handed to the page-request unit
  typedef struct packed {
    logic [PORT_W-1:0] port;
    page_rsp_t rsp;
  } prgr_t;

  // context-stage outcome of a page request, from the response router
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic record;
    logic stale;
  } prq_outcome_t;

  // page-request record, 32 bytes
  typedef struct packed {
    logic [127:0] reserved_hi;
    logic [VPN_W-1:0] page;
    logic [11:0] page_zero;
    logic [2:0] reserved_top;
    logic [PRG_INDEX_W-1:0] group;
    logic [PID_W-1:0] pid;
    logic [DID_W-1:0] did;
    logic [5:0] reserved_mid;
    logic [PORT_W-1:0] port;
    logic [1:0] reserved_flags;
    logic pid_valid;
    logic last;
    logic priv;
    logic exec;
    logic write;
    logic read;
  } prq_record_t;

  typedef struct packed {
    logic valid;
    logic [CTX_IDX_W-1:0] idx;
    logic set_seen_4k;
    logic set_seen_2m;
  } sticky_update_t;

  typedef struct packed {
    logic valid;
    logic [CTX_IDX_W-1:0] idx;
    logic first_2m;
  } predictor_update_t;

  typedef struct packed {
    sticky_update_t    sticky;
    predictor_update_t predictor;
  } pred_update_t;

  typedef struct packed {
    logic pin_done;
    logic stale;
    xlate_status_e status;
  } pin_rsp_t;

  // end of a fill that carries a PIN, from the main TLB's write stage to the command queue
  typedef enum logic [1:0] {
    PIN_FILL_PINNED  = 2'd0,
    PIN_FILL_LIMIT   = 2'd1,
    PIN_FILL_DROPPED = 2'd2
  } pin_fill_status_e;

  typedef struct packed {pin_fill_status_e status;} pin_fill_t;

  typedef struct packed {
    dir_mode_e dir_mode;
    logic [PPN_W-1:0] ddt_ppn;
    logic [PF_DIST_W-1:0] pf_dist;
    logic quiesce_invalidate;
    logic [HYST_W-1:0] idle_hyst;
  } cfg_t;

  // common helpers
  function automatic logic [PA_W-1:0] ppn_to_pa(input logic [PPN_W-1:0] ppn);
    return {ppn, {PAGE_W{1'b0}}};
  endfunction

endpackage
