package lgn_cmdq_pkg;

  import lgn_pkg::*;

  localparam int unsigned CMDQ_SLOTS = 16;
  localparam int unsigned CMDQ_SLOT_W = 4;
  localparam int unsigned CMDQ_COUNT_W = 5;
  localparam int unsigned CMDQ_BURST_MAX = 4;
  localparam int unsigned CMDQ_BURST_W = 3;

  // cycles from the flip marker handshake until every port reports its new previous epoch
  localparam int unsigned FLIP_SETTLE = 3;
  localparam int unsigned FLIP_SETTLE_W = 2;

  // command fields
  localparam int unsigned CMD_FLAG0 = 8;
  localparam int unsigned CMD_FLAG1 = 9;
  localparam int unsigned CMD_TAG_LSB = 16;

  // PRGR fields
  localparam int unsigned PRGR_PORT_LSB = 8;
  localparam int unsigned PRGR_PID_VALID = 10;
  localparam int unsigned PRGR_CODE_LSB = 12;
  localparam int unsigned PRGR_DID_LSB = 16;
  localparam int unsigned PRGR_PID_LSB = 32;
  localparam int unsigned PRGR_GROUP_LSB = 52;

  typedef enum logic [3:0] {
    X_IDLE,
    X_INVAL,
    X_PIN,
    X_PIN_WAIT,
    X_PIN_FILL,
    X_RESUME,
    X_PRGR,
    X_SYNC_INVAL,
    X_SYNC_STALE,
    X_SYNC_FLIP,
    X_SYNC_SETTLE,
    X_SYNC_EPOCH,
    X_SYNC_MSI_WAIT
  } exec_state_e;

  typedef struct packed {
    logic [63:0] dw1;
    logic [63:0] dw0;
  } cmd_words_t;

  typedef struct packed {
    logic [STALL_TAG_W-1:0] tag;
    logic retry;
  } resume_req_t;

  // bits that a command may set, everything else is reserved
  function automatic logic [63:0] dw0_allowed(input logic [7:0] opcode);
    case (opcode)
      OP_INVAL_VA:   return 64'h0000_FFFF_FFFF_01FF;
      OP_INVAL_GPA:  return 64'h0000_0000_FFFF_00FF;
      OP_INVAL_ASID: return 64'h0000_FFFF_FFFF_00FF;
      OP_INVAL_VMID: return 64'h0000_0000_FFFF_00FF;
      OP_INVAL_CTX:  return 64'h000F_FFFF_FFFF_01FF;
      OP_INVAL_ALL:  return 64'h0000_0000_0000_00FF;
      OP_PIN:        return 64'h000F_FFFF_FFFF_03FF;
      OP_RESUME:     return 64'h0000_0000_003F_01FF;
      OP_SYNC:       return 64'hFFFF_FFFF_0000_03FF;
      OP_PRGR:       return 64'h1FFF_FFFF_FFFF_F7FF;
      default:       return 64'h0;
    endcase
  endfunction

  function automatic logic [63:0] dw1_allowed(input logic [7:0] opcode);
    case (opcode)
      OP_INVAL_VA, OP_INVAL_GPA, OP_PIN: return 64'hFFFF_FFFF_FFFF_F000;
      OP_SYNC: return 64'h0000_FFFF_FFFF_FFFC;
      default: return 64'h0;
    endcase
  endfunction

  function automatic logic opcode_known(input logic [7:0] opcode);
    return (opcode >= OP_INVAL_VA) && (opcode <= OP_PRGR);
  endfunction

  function automatic logic prgr_code_known(input logic [PRG_CODE_W-1:0] code);
    return (code == PRG_SUCCESS) || (code == PRG_INVALID) || (code == PRG_FAILURE);
  endfunction

  function automatic logic cmd_legal(input logic [63:0] dw0, input logic [63:0] dw1);
    return opcode_known(dw0[7:0]) && ((dw0 & ~dw0_allowed(dw0[7:0])) == '0) &&
        ((dw1 & ~dw1_allowed(dw0[7:0])) == '0) &&
        ((dw0[7:0] != OP_PRGR) || prgr_code_known(dw0[PRGR_CODE_LSB+:PRG_CODE_W]));
  endfunction

  function automatic inval_t cmd_inval(input cmd_words_t cmd);
    inval_t inval;
    inval = '0;
    inval.vmid = cmd.dw0[31:16];
    inval.asid = cmd.dw0[47:32];
    inval.vpn = cmd.dw1[PAGE_W+TAG_VPN_W-1:PAGE_W];
    case (cmd.dw0[7:0])
      OP_INVAL_VA: begin
        inval.scope = INV_VA;
        inval.asid_valid = cmd.dw0[CMD_FLAG0];
      end
      OP_INVAL_GPA: inval.scope = INV_GPA;
      OP_INVAL_ASID: begin
        inval.scope = INV_ASID;
        inval.asid_valid = 1'b1;
      end
      OP_INVAL_VMID: inval.scope = INV_VMID;
      OP_INVAL_CTX: begin
        inval.scope = INV_CTX;
        inval.vmid = '0;
        inval.asid = '0;
        inval.did = cmd.dw0[31:16];
        inval.pid_valid = cmd.dw0[CMD_FLAG0];
        inval.pid = cmd.dw0[51:32];
      end
      default: inval.scope = INV_ALL;
    endcase
    if (inval.scope != INV_VA && inval.scope != INV_GPA) begin
      inval.vpn = '0;
    end
    if (!inval.asid_valid) begin
      inval.asid = '0;
    end
    if (inval.scope == INV_ALL) begin
      inval.vmid = '0;
    end
    return inval;
  endfunction

  function automatic marker_t cmd_resume(input logic [63:0] dw0);
    marker_t marker;
    marker.kind = MARK_RESUME;
    {marker.port, marker.slot} = dw0[CMD_TAG_LSB+:STALL_TAG_W];
    marker.retry = dw0[CMD_FLAG0];
    return marker;
  endfunction

  function automatic xreq_t cmd_pin(input cmd_words_t cmd);
    xreq_t pin;
    pin = '0;
    pin.pin = 1'b1;
    pin.req.did = cmd.dw0[31:16];
    pin.req.pid = cmd.dw0[CMD_FLAG1] ? cmd.dw0[51:32] : '0;
    pin.req.vpn = cmd.dw1[63:PAGE_W];
    pin.req.access.write = cmd.dw0[CMD_FLAG0];
    return pin;
  endfunction

  function automatic prgr_t cmd_prgr(input logic [63:0] dw0);
    prgr_t prgr;
    prgr.port = dw0[PRGR_PORT_LSB+:PORT_W];
    prgr.rsp.did = dw0[PRGR_DID_LSB+:DID_W];
    prgr.rsp.pid_valid = dw0[PRGR_PID_VALID];
    prgr.rsp.pid = dw0[PRGR_PID_VALID] ? dw0[PRGR_PID_LSB+:PID_W] : '0;
    prgr.rsp.group = dw0[PRGR_GROUP_LSB+:PRG_INDEX_W];
    prgr.rsp.code = dw0[PRGR_CODE_LSB+:PRG_CODE_W];
    return prgr;
  endfunction

endpackage
