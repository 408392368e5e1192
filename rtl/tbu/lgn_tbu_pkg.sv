package lgn_tbu_pkg;

  import lgn_pkg::*;

  // The unit sizes are parameters of lgn_tbu and its submodules; the widths that follow from
  // them are formed inside the modules.
  localparam int unsigned ATOP_W = 6;
  localparam int unsigned LOOKUP_PORTS = 3;

  // lookup and allocation ports, in priority order
  typedef enum logic [1:0] {
    LP_AR  = 2'd0,
    LP_AW  = 2'd1,
    LP_TBL = 2'd2
  } lookup_port_e;

  // fields that pass downstream unchanged
  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [LEN_W-1:0]  len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic              lock;
    logic [3:0]        cache;
    logic [2:0]        prot;
    logic [3:0]        qos;
    logic [3:0]        region;
    logic [USER_W-1:0] user;
    logic [ATOP_W-1:0] atop;
  } ax_attr_t;

  // upstream address beat, as accepted
  typedef struct packed {
    ax_attr_t        attr;
    logic [VA_W-1:0] addr;
  } ax_t;

  typedef struct packed {
    ax_attr_t        attr;
    logic [PA_W-1:0] addr;
  } dn_ax_t;

  // translation kept in the micro-TLB and the same-page filters
  typedef struct packed {
    xlate_kind_e       kind;
    logic [VMID_W-1:0] vmid;
    logic [ASID_W-1:0] asid;
    logic              is_global;
    page_size_e        size;
    page_size_e        s1_size;
    logic [PPN_W-1:0]  ppn;
    perm_t             perm;
    logic              dirty;
  } xlate_t;

  // part of a translation a waiting transaction keeps
  typedef struct packed {
    xlate_kind_e      kind;
    page_size_e       size;
    logic [PPN_W-1:0] ppn;
  } held_t;

  // context and 4 KiB page of a transaction
  typedef struct packed {
    logic [DID_W-1:0] did;
    logic [PID_W-1:0] pid;
    logic [VPN_W-1:0] vpn;
  } tag_t;

  typedef struct packed {
    tag_t    tag;
    access_t access;
  } lookup_t;

  typedef struct packed {
    tag_t   tag;
    logic   priv_seen;
    xlate_t xlate;
  } utlb_entry_t;

  // micro-TLB entry of the page that a lookup found but that does not allow its access, which
  // the fill of its miss overwrites
  localparam int unsigned UTLB_INDEX_W = $clog2(UTLB_ENTRIES);

  typedef struct packed {
    logic                    valid;
    logic [UTLB_INDEX_W-1:0] index;
  } utlb_replace_t;

  // a miss-buffer entry: a demand miss has an owner in the transaction table, which keeps the
  // flag itself, a prefetch has none
  typedef struct packed {
    logic          owner_valid;
    logic          prefetch;
    lookup_t       query;
    utlb_replace_t replace;
  } alloc_t;

  // page-number bits below the page size
  function automatic logic [26:0] low_mask(input page_size_e size);
    logic [26:0] mask;
    case (size)
      PAGE_2M:   mask = 27'h1ff;
      PAGE_1G:   mask = 27'h3ffff;
      PAGE_512G: mask = 27'h7ffffff;
      default:   mask = '0;
    endcase
    return mask;
  endfunction

  function automatic access_t access_of(input logic write, input logic exec, input logic priv);
    access_t access;
    access.write = write;
    access.exec  = !write && exec;
    access.priv  = priv;
    return access;
  endfunction

  function automatic lookup_t lookup_of(input logic write, input logic [VPN_W-1:0] vpn,
                                        input logic [USER_W-1:0] user, input logic exec,
                                        input logic priv);
    lookup_t query;
    query.tag.did = user[DID_W-1:0];
    query.tag.pid = user[PID_LSB+PID_W-1:PID_LSB];
    query.tag.vpn = vpn;
    query.access  = access_of(write, exec, priv);
    return query;
  endfunction

  // the access may use this translation without asking the central path
  function automatic logic access_allowed(input xlate_kind_e kind, input perm_t perm,
                                          input logic dirty, input logic priv_seen,
                                          input access_t access);
    logic perm_ok;
    logic priv_ok;
    if (access.write) begin
      perm_ok = perm.w && dirty;
    end else if (access.exec) begin
      perm_ok = perm.x;
    end else begin
      perm_ok = perm.r;
    end

    // privileged use only after the central path allowed one, because SUM is not known here, and
    // never a privileged fetch from a user page, which SUM does not cover
    if ((kind == KIND_BYPASS) || (kind == KIND_S2)) begin
      priv_ok = 1'b1;
    end else if (access.priv) begin
      priv_ok = priv_seen && !(access.exec && perm.u);
    end else begin
      priv_ok = perm.u;
    end
    return perm_ok && priv_ok;
  endfunction

  // bypass entries cover every page of their context below 2^48
  function automatic logic tag_match(input tag_t entry, input xlate_kind_e kind,
                                     input page_size_e size, input tag_t query);
    logic same_page;
    if (kind == KIND_BYPASS) begin
      same_page = (query.vpn[VPN_W-1:PA_W-PAGE_W] == '0);
    end else begin
      same_page = ((query.vpn & ~VPN_W'(low_mask(size))) == entry.vpn);
    end
    return (entry.did == query.did) && (entry.pid == query.pid) && same_page;
  endfunction

  // invalidation scope against one cached translation
  function automatic logic inval_match(input logic [DID_W-1:0] did, input logic [PID_W-1:0] pid,
                                       input logic [TAG_VPN_W-1:0] vpn, input xlate_kind_e kind,
                                       input logic [VMID_W-1:0] vmid, input logic [ASID_W-1:0] asid,
                                       input logic is_global, input page_size_e size,
                                       input page_size_e s1_size, input inval_t inval);
    logic stage1;
    logic same_vmid;
    logic s1_page;
    logic s2_page;
    logic asid_ok;
    logic [TAG_VPN_W-1:0] s1_mask;
    logic [TAG_VPN_W-1:0] s2_mask;
    logic match;

    stage1 = (kind == KIND_S1) || (kind == KIND_NESTED);
    same_vmid = (vmid == inval.vmid);
    s1_mask = ~TAG_VPN_W'(low_mask((kind == KIND_NESTED) ? s1_size : size));
    s2_mask = ~TAG_VPN_W'(low_mask(size));
    s1_page = ((vpn & s1_mask) == (inval.vpn & s1_mask));
    s2_page = ((vpn & s2_mask) == (inval.vpn & s2_mask));
    asid_ok = !is_global && (asid == inval.asid);

    unique case (inval.scope)
      INV_VA:   match = stage1 && same_vmid && s1_page && (!inval.asid_valid || asid_ok);
      INV_GPA:  match = same_vmid && (((kind == KIND_S2) && s2_page) || (kind == KIND_NESTED));
      INV_ASID: match = stage1 && same_vmid && asid_ok;
      INV_VMID: match = (kind != KIND_BYPASS) && same_vmid;
      INV_CTX:  match = (did == inval.did) && (!inval.pid_valid || (pid == inval.pid));
      INV_ALL:  match = 1'b1;
      default:  match = 1'b0;
    endcase
    return match;
  endfunction

  // page number from the translation, address bits below the page size from the request
  function automatic logic [PA_W-1:0] compose_pa(input held_t held, input logic [PA_W-1:0] address);
    logic [PPN_W-1:0] keep;
    keep = ~PPN_W'(low_mask(held.size));
    if (held.kind == KIND_BYPASS) begin
      return address;
    end
    return {(held.ppn & keep) | (address[PA_W-1:PAGE_W] & ~keep), address[PAGE_W-1:0]};
  endfunction

endpackage
