module lgn_ptw_step
  import lgn_pkg::*;
  import lgn_ptw_pkg::*;
(
    input  walk_slot_t                 slot_i,
    input  pte_t                       pte_i,
    input  logic                       err_i,
    output walk_slot_t                 slot_o,
    output logic                       fill_o,
    output logic                       fill_stage2_o,
    output logic                       fill_table_page_o,
    output logic                       fill_global_o,
    output logic       [  LEVEL_W-1:0] fill_level_o,
    output logic       [TAG_VPN_W-1:0] fill_page_o,
    output logic       [   GPPN_W-1:0] fill_ppn_o,
    output logic                       fill_write_o
);

  logic stage2;
  logic [LEVEL_W-1:0] level;
  logic leaf;
  logic [PTE_PPN_W-1:0] ppn;
  logic [PTE_PPN_W-1:0] mask;
  logic need_dirty;
  logic format_fault;
  logic range_fault;
  logic misaligned;
  logic allowed;
  logic missing;
  logic update_enable;
  logic page_fault;
  logic s1_global;
  logic table_write;
  logic [PPN_W-1:0] spa;
  logic [PTE_PPN_W-1:0] output_page;
  perm_t perm;

  assign stage2 = slot_i.state == WS_S2_READ_WAIT;
  assign level = stage2 ? slot_i.s2_level : slot_i.s1_level;
  assign leaf = pte_i.r || pte_i.x;
  assign ppn = pte_i.ppn;
  assign mask = level_mask(level);
  assign perm = '{r: pte_i.r, w: pte_i.w, x: pte_i.x, u: pte_i.u};

  // checks in the order of their precedence
  assign need_dirty = stage2 ? (slot_i.s2_purpose == S2_AD_TABLE ||
                                (slot_i.s2_purpose == S2_FINAL && slot_i.key.access.write)) :
      slot_i.key.access.write;
  assign format_fault = !pte_i.v || pte_i.reserved != '0 || (pte_i.w && !pte_i.r) ||
      (!leaf && (pte_i.a || pte_i.d || pte_i.u || level == '0));
  assign range_fault = (stage2 || slot_i.key.mode != MODE_NESTED) && ppn[PTE_PPN_W-1:PPN_W] != '0;
  assign misaligned = leaf && (ppn & mask) != '0;
  assign allowed = stage2 ? s2_allows(
      perm, slot_i.s2_purpose, slot_i.key.access.write, slot_i.key.access.exec
  ) : s1_allows(
      perm, slot_i.key.access, slot_i.key.sum
  );
  assign missing = !pte_i.a || (need_dirty && !pte_i.d);
  assign update_enable = slot_i.key.ade && !slot_i.key.prefetch;
  assign page_fault = format_fault || range_fault || misaligned ||
      (leaf && (!allowed || (missing && !update_enable)));

  assign s1_global = slot_i.s1_global || pte_i.g;
  assign table_write = slot_i.key.mode == MODE_NESTED && missing && !slot_i.table_dirty;
  assign spa = (ppn[PPN_W-1:0] & ~mask[PPN_W-1:0]) | (slot_i.s2_gppn[PPN_W-1:0] & mask[PPN_W-1:0]);
  assign output_page = (ppn & ~mask) | (slot_i.key.vpn[PTE_PPN_W-1:0] & mask);

  always_comb begin
    slot_o = slot_i;
    fill_o = 1'b0;
    fill_stage2_o = stage2;
    fill_table_page_o = 1'b0;
    fill_global_o = 1'b0;
    fill_level_o = level;
    fill_page_o = stage2 ? slot_i.s2_gppn : slot_i.key.vpn[TAG_VPN_W-1:0];
    fill_ppn_o = ppn[GPPN_W-1:0];
    fill_write_o = 1'b0;

    if (err_i) begin
      slot_o = fault_slot(slot_i, CAUSE_ACCESS_FAULT, 1'b0, '0);
    end else if (page_fault) begin
      if (stage2) begin
        slot_o = fault_slot(slot_i, CAUSE_GUEST_PAGE_FAULT, slot_i.s2_purpose != S2_FINAL,
                            VPN_W'(slot_i.s2_gppn));
      end else begin
        slot_o = fault_slot(slot_i, CAUSE_S1_PAGE_FAULT, 1'b0, '0);
      end
    end else if (!leaf && stage2) begin
      fill_o = 1'b1;
      slot_o.s2_level = level - 1'b1;
      slot_o = s2_read_at(slot_o, ppn[PPN_W-1:0]);
    end else if (!leaf) begin
      // a nested table page beyond the fill width faults at stage 2 and is not cached
      fill_o = ppn[PTE_PPN_W-1:GPPN_W] == '0;
      fill_global_o = s1_global;
      slot_o.s1_global = s1_global;
      slot_o.s1_level = level - 1'b1;
      slot_o.s1_table = ppn[GPPN_W-1:0];
      if (slot_i.key.mode == MODE_NESTED) begin
        slot_o = start_s2(slot_o, VPN_W'(ppn), S2_TABLE);
      end else begin
        slot_o = s1_read_at(slot_o, ppn[PPN_W-1:0]);
      end
    end else if (stage2) begin
      slot_o.s2_spa = spa;
      fill_table_page_o = 1'b1;
      fill_ppn_o = GPPN_W'(spa);
      case (slot_i.s2_purpose)
        S2_TABLE: begin
          // the leaf stays in the update registers for the D that the stage-1 leaf may need
          slot_o = begin_update(slot_o, UPD_TABLE_A, slot_i.pte_addr, pte_i, 1'b0);
          slot_o.table_level = level;
          slot_o.table_kept = 1'b1;
          slot_o.table_dirty = pte_i.w && pte_i.d;
          if (!missing) begin
            fill_o = 1'b1;
            fill_write_o = pte_i.w && pte_i.d;
            slot_o = s1_read_at(slot_o, spa);
          end
        end
        S2_AD_TABLE: begin
          slot_o = begin_update(slot_o, UPD_TABLE_D, slot_i.pte_addr, pte_i, 1'b1);
          slot_o.table_level = level;
          slot_o.table_kept = 1'b1;
          slot_o.table_dirty = !missing;
          slot_o.table_update = missing;
          if (!missing) begin
            fill_o = 1'b1;
            fill_write_o = 1'b1;
          end
          slot_o = start_s2(slot_o, VPN_W'(slot_i.final_gppn), S2_FINAL);
        end
        default: begin
          slot_o.s2_pte = pte_i;
          slot_o.s2_pte_addr = slot_i.pte_addr;
          slot_o.s2_leaf_level = level;
          slot_o.s2_update = missing;
          slot_o.result_ppn = spa;
          slot_o = next_update(slot_o);
        end
      endcase
    end else begin
      slot_o.s1_pte = pte_i;
      slot_o.s1_pte_addr = slot_i.pte_addr;
      slot_o.s1_update = missing;
      slot_o.table_update = table_write;
      if (slot_i.key.mode == MODE_NESTED) begin
        slot_o.final_gppn = output_page[GPPN_W-1:0];
        // the stage-1 leaf update is a write to its table page at stage 2
        if (table_write && slot_i.table_kept && !slot_i.update_compare.w) begin
          slot_o = fault_slot(slot_o, CAUSE_GUEST_PAGE_FAULT, 1'b1, VPN_W'(slot_i.s1_table));
        end else if (table_write && !slot_i.table_kept) begin
          slot_o = start_s2(slot_o, VPN_W'(slot_i.s1_table), S2_AD_TABLE);
        end else begin
          slot_o = start_s2(slot_o, VPN_W'(output_page), S2_FINAL);
        end
      end else begin
        slot_o.s2_update = 1'b0;
        slot_o.result_ppn = output_page[PPN_W-1:0];
        slot_o = next_update(slot_o);
      end
    end
  end

endmodule
