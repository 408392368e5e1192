module lgn_tbu_order_formal
  import lgn_pkg::*;
  import lgn_tbu_pkg::*;
#(
    parameter int unsigned DS_OUTSTANDING = 4,
    parameter int unsigned MB_DEPTH       = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // upstream masters, two IDs
    input logic ar_valid_i,
    input logic ar_id_i,
    input logic ar_watch_i,
    input logic aw_valid_i,
    input logic aw_id_i,
    input logic aw_watch_i,
    input logic w_valid_i,
    input logic r_ready_i,
    input logic b_ready_i,

    // lookups at the handshake, one cycle later, and on the table port
    input logic [1:0] hit_i,
    input logic [1:0] late_hit_i,
    input logic [1:0] late_match_i,
    input logic [1:0] late_gnt_i,
    input logic [1:0] late_match_slot_i,
    input logic [1:0] late_gnt_slot_i,
    input logic       lookup_hit_i,
    input logic       lookup_match_i,
    input logic       lookup_gnt_i,
    input logic       lookup_match_slot_i,
    input logic       lookup_gnt_slot_i,

    // answers and markers
    input logic          rsp_valid_i,
    input tbu_rsp_kind_e rsp_kind_i,
    input logic          rsp_slot_i,
    input tbu_status_e   rsp_status_i,
    input perm_t         rsp_perm_i,
    input logic          rsp_dirty_i,
    input access_t       rsp_access_i,
    input logic          resume_term_i,

    // downstream slave
    input logic       dn_ar_ready_i,
    input logic       dn_aw_ready_i,
    input logic       dn_w_ready_i,
    input logic       dn_r_valid_i,
    input logic       dn_r_id_i,
    input logic [1:0] dn_r_resp_i,
    input logic       dn_b_valid_i,
    input logic       dn_b_id_i
);

  localparam int unsigned DEPTH = DS_OUTSTANDING;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1) + 1;

  // start in reset
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= initialized || !rst_ni;
  end

  assume property (@(posedge clk_i) initialized || !rst_ni);

  lgn_axi_if #(
      .ADDR_W(PA_W),
      .DATA_W(UP_DATA_W),
      .ID_W  (ID_W),
      .USER_W(USER_W)
  ) dn ();

  // trackers: one watched read and one watched write
  logic             rd_picked;
  logic             rd_track;
  logic             rd_id;
  logic [CNT_W-1:0] rd_ahead;
  logic             wr_picked;
  logic             wr_track;
  logic             wr_id;
  logic [CNT_W-1:0] wr_ahead;
  logic [IDX_W-1:0] wr_index;
  logic             wr_passed;

  // upstream beats: the watched read is the only burst of two beats, the watched write the only
  // address with bit 0 set, and a write accepted after it has bit 1 set
  logic [      1:0] accept_room;
  logic [      1:0] new_valid;
  logic [      1:0] new_fire;
  logic [IDX_W-1:0] new_index   [2];
  ax_t              new_ax      [2];
  logic             rd_mark;
  logic             wr_mark;

  assign rd_mark   = ar_watch_i && !rd_picked;
  assign wr_mark   = aw_watch_i && !wr_picked;
  assign new_valid = {aw_valid_i, ar_valid_i};
  assign new_fire  = new_valid & accept_room & {2{rst_ni}};

  always_comb begin
    new_ax[0] = '0;
    new_ax[0].attr.id = ID_W'(ar_id_i);
    new_ax[0].attr.len = LEN_W'(rd_mark);
    new_ax[1] = '0;
    new_ax[1].attr.id = ID_W'(aw_id_i);
    new_ax[1].addr[0] = wr_mark;
    new_ax[1].addr[1] = wr_picked;
  end

  // units under proof
  logic [1:0] dn_room;
  logic [1:0] dn_load;
  logic [1:0] dn_fast;
  dn_ax_t dn_table_ax[2];
  dn_ax_t dn_fast_ax[2];
  logic lookup_valid;
  lookup_t lookup_query;
  logic r_last;
  logic [ID_W-1:0] r_id;
  logic b_done;
  logic [ID_W-1:0] b_id;
  logic rd_err_valid;
  logic [ID_W-1:0] rd_err_id;
  logic [LEN_W-1:0] rd_err_len;
  logic rd_err_take;
  logic rd_err_sent;
  logic [ID_W-1:0] rd_err_sent_id;
  logic wr_err_valid;
  logic [ID_W-1:0] wr_err_id;
  logic wr_err_take;
  logic [DEPTH-1:0] dispatched;
  logic [DEPTH-1:0] term;
  logic w_drop_done;
  logic [IDX_W-1:0] w_drop_index;
  logic prev_epoch_empty;
  logic order_busy;
  logic dn_busy;
  logic err_busy;
  logic w_ready;
  logic up_r_valid;
  logic [ID_W-1:0] up_r_id;
  logic [UP_DATA_W-1:0] up_r_data;
  logic [1:0] up_r_resp;
  logic up_r_last;
  logic up_b_valid;
  logic [ID_W-1:0] up_b_id;
  logic [1:0] up_b_resp;
  held_t held_none[2];
  logic [PPN_W-1:0] page_none[2];
  logic [MB_IDX_W-1:0] match_slot[2];
  logic [MB_IDX_W-1:0] gnt_slot[2];

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      held_none[ch]  = '0;
      page_none[ch]  = '0;
      match_slot[ch] = MB_IDX_W'(late_match_slot_i[ch]);
      gnt_slot[ch]   = MB_IDX_W'(late_gnt_slot_i[ch]);
    end
  end

  lgn_tbu_order #(
      .DS_OUTSTANDING(DS_OUTSTANDING),
      .MB_DEPTH      (MB_DEPTH)
  ) u_order (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .accept_room_o      (accept_room),
      .new_index_o        (new_index),
      .new_fire_i         (new_fire),
      .new_ax_i           (new_ax),
      .new_hit_i          (hit_i),
      .late_hit_i         (late_hit_i),
      .late_held_i        (held_none),
      .late_match_i       (late_match_i),
      .late_match_slot_i  (match_slot),
      .late_gnt_i         (late_gnt_i),
      .late_gnt_slot_i    (gnt_slot),
      .lookup_valid_o     (lookup_valid),
      .lookup_query_o     (lookup_query),
      .lookup_hit_i       (lookup_hit_i),
      .lookup_held_i      ('0),
      .lookup_match_i     (lookup_match_i),
      .lookup_match_slot_i(MB_IDX_W'(lookup_match_slot_i)),
      .lookup_gnt_i       (lookup_gnt_i),
      .lookup_gnt_slot_i  (MB_IDX_W'(lookup_gnt_slot_i)),
      .rsp_valid_i        (rsp_valid_i),
      .rsp_kind_i         (rsp_kind_i),
      .rsp_slot_i         (MB_IDX_W'(rsp_slot_i)),
      .rsp_status_i       (rsp_status_i),
      .rsp_held_i         ('0),
      .rsp_perm_i         (rsp_perm_i),
      .rsp_dirty_i        (rsp_dirty_i),
      .rsp_access_i       (rsp_access_i),
      .resume_term_i      (resume_term_i),
      .dn_room_i          (dn_room),
      .dn_load_o          (dn_load),
      .dn_fast_o          (dn_fast),
      .dn_table_ax_o      (dn_table_ax),
      .dn_fast_ax_o       (dn_fast_ax),
      .dn_r_last_i        (r_last),
      .dn_r_id_i          (r_id),
      .dn_b_i             (b_done),
      .dn_b_id_i          (b_id),
      .rd_err_valid_o     (rd_err_valid),
      .rd_err_id_o        (rd_err_id),
      .rd_err_len_o       (rd_err_len),
      .rd_err_take_i      (rd_err_take),
      .rd_err_sent_i      (rd_err_sent),
      .rd_err_sent_id_i   (rd_err_sent_id),
      .wr_err_valid_o     (wr_err_valid),
      .wr_err_id_o        (wr_err_id),
      .wr_err_take_i      (wr_err_take),
      .issued_o           (dispatched),
      .term_o             (term),
      .w_drop_done_i      (w_drop_done),
      .w_drop_index_i     (w_drop_index),
      .prev_epoch_empty_o (prev_epoch_empty),
      .busy_o             (order_busy)
  );

  lgn_tbu_downstream #(
      .DS_OUTSTANDING(DS_OUTSTANDING)
  ) u_downstream (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dn            (dn),
      .room_o        (dn_room),
      .load_i        (dn_load),
      .fast_i        (dn_fast),
      .table_ax_i    (dn_table_ax),
      .fast_ax_i     (dn_fast_ax),
      .fast_page_i   (page_none),
      .aw_fire_i     (new_fire[1]),
      .aw_index_i    (new_index[1]),
      .w_data_i      ('0),
      .w_strb_i      ('0),
      .w_last_i      (1'b1),
      .w_valid_i     (w_valid_i),
      .w_ready_o     (w_ready),
      .issued_i      (dispatched),
      .term_i        (term),
      .w_drop_done_o (w_drop_done),
      .w_drop_index_o(w_drop_index),
      .busy_o        (dn_busy)
  );

  lgn_tbu_error_resp u_error_resp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dn_r_valid_i    (dn.r_valid),
      .dn_r_ready_o    (dn.r_ready),
      .dn_r_id_i       (dn.r_id),
      .dn_r_data_i     ('0),
      .dn_r_resp_i     (dn.r_resp),
      .dn_r_last_i     (dn.r_last),
      .dn_b_valid_i    (dn.b_valid),
      .dn_b_ready_o    (dn.b_ready),
      .dn_b_id_i       (dn.b_id),
      .dn_b_resp_i     (dn.b_resp),
      .up_r_valid_o    (up_r_valid),
      .up_r_ready_i    (r_ready_i),
      .up_r_id_o       (up_r_id),
      .up_r_data_o     (up_r_data),
      .up_r_resp_o     (up_r_resp),
      .up_r_last_o     (up_r_last),
      .up_b_valid_o    (up_b_valid),
      .up_b_ready_i    (b_ready_i),
      .up_b_id_o       (up_b_id),
      .up_b_resp_o     (up_b_resp),
      .rd_err_valid_i  (rd_err_valid),
      .rd_err_id_i     (rd_err_id),
      .rd_err_len_i    (rd_err_len),
      .rd_err_take_o   (rd_err_take),
      .rd_err_sent_o   (rd_err_sent),
      .rd_err_sent_id_o(rd_err_sent_id),
      .wr_err_valid_i  (wr_err_valid),
      .wr_err_id_i     (wr_err_id),
      .wr_err_take_o   (wr_err_take),
      .r_last_o        (r_last),
      .r_id_o          (r_id),
      .b_o             (b_done),
      .b_id_o          (b_id),
      .busy_o          (err_busy)
  );

  // miss-buffer slots, kept as the translation port keeps them
  lgn_tbu_slot_env u_slot_env (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .late_match_i       (late_match_i),
      .late_gnt_i         (late_gnt_i),
      .late_match_slot_i  (late_match_slot_i),
      .late_gnt_slot_i    (late_gnt_slot_i),
      .lookup_match_i     (lookup_match_i),
      .lookup_gnt_i       (lookup_gnt_i),
      .lookup_match_slot_i(lookup_match_slot_i),
      .lookup_gnt_slot_i  (lookup_gnt_slot_i),
      .rsp_valid_i        (rsp_valid_i),
      .rsp_kind_i         (rsp_kind_i),
      .rsp_slot_i         (rsp_slot_i),
      .rsp_status_i       (rsp_status_i),
      .resume_term_i      (resume_term_i)
  );

  // downstream handshakes
  logic dn_ar_fire;
  logic dn_aw_fire;
  logic dn_w_fire;
  logic dn_r_fire;
  logic dn_b_fire;
  logic dn_ar_id;
  logic dn_aw_id;

  assign dn.ar_ready = dn_ar_ready_i;
  assign dn.aw_ready = dn_aw_ready_i;
  assign dn.w_ready  = dn_w_ready_i;
  assign dn_ar_fire  = dn.ar_valid && dn_ar_ready_i;
  assign dn_aw_fire  = dn.aw_valid && dn_aw_ready_i;
  assign dn_w_fire   = dn.w_valid && dn_w_ready_i;
  assign dn_r_fire   = dn.r_valid && dn.r_ready;
  assign dn_b_fire   = dn.b_valid && dn.b_ready;
  assign dn_ar_id    = dn.ar_id[0];
  assign dn_aw_id    = dn.aw_id[0];

  // Only two IDs reach the unit, so the open-burst flags of the others stay clear. This is proved
  // on its own (task ids) and assumed by the other tasks, to spare each proof that lemma.
  m_two_ids :
  assume property (@(posedge clk_i) !initialized || (u_error_resp.open_q >> 2) == '0);

  a_two_ids :
  assert property (@(posedge clk_i) !initialized || (u_error_resp.open_q >> 2) == '0);

  // the slave sees two IDs only
  a_dn_ids :
  assert property (@(posedge clk_i) !initialized ||
      ((!dn.ar_valid || dn.ar_id[ID_W-1:1] == '0) && (!dn.aw_valid || dn.aw_id[ID_W-1:1] == '0)));

  // Slave model. Reads of an ID return in AR order, and only the watched read has two beats.
  // Writes return B once their single W beat has arrived, W beats come in AW order, and the B
  // of the watched write has EXOKAY.
  logic [      1:0][CNT_W-1:0] dn_rd_open;
  logic                        dn_rd_watched;
  logic                        dn_rd_seen;
  logic [CNT_W-1:0]            dn_rd_ahead;
  logic                        dn_rd_second;
  logic [      1:0][CNT_W-1:0] dn_wr_done;
  logic                        dn_wr_watched;
  logic                        dn_wr_watched_done;
  logic [CNT_W-1:0]            dn_wr_ahead;
  logic [DEPTH-1:0]            dn_w_ids;
  logic [DEPTH-1:0]            dn_w_watch;
  logic [CNT_W-1:0]            dn_w_count;
  logic                        dn_rd_head;
  logic                        dn_wr_head;
  logic                        w_head_id;
  logic                        w_head_watch;

  assign dn_rd_head = dn_rd_watched && (dn_rd_ahead == '0) && (dn.r_id[0] == rd_id);
  assign dn_wr_head = dn_wr_watched_done && (dn_wr_ahead == '0) && (dn.b_id[0] == wr_id);
  assign w_head_id = dn_w_ids[0];
  assign w_head_watch = dn_w_watch[0];

  assign dn.r_valid = dn_r_valid_i && (dn_rd_open[dn_r_id_i] != '0);
  assign dn.r_id = ID_W'(dn_r_id_i);
  assign dn.r_data = '0;
  assign dn.r_resp = dn_r_resp_i;
  assign dn.r_last = !dn_rd_head || dn_rd_second;
  assign dn.b_valid = dn_b_valid_i && (dn_wr_done[dn_b_id_i] != '0);
  assign dn.b_id = ID_W'(dn_b_id_i);
  assign dn.b_resp = dn_wr_head ? 2'b01 : AXI_RESP_OKAY;

  // W accepted only behind its AW
  assume property (@(posedge clk_i) !dn_w_ready_i || dn_w_count != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dn_rd_open[0] <= '0;
      dn_rd_open[1] <= '0;
      dn_rd_watched <= 1'b0;
      dn_rd_seen <= 1'b0;
      dn_rd_ahead <= '0;
      dn_rd_second <= 1'b0;
      dn_wr_done[0] <= '0;
      dn_wr_done[1] <= '0;
      dn_wr_watched <= 1'b0;
      dn_wr_watched_done <= 1'b0;
      dn_wr_ahead <= '0;
      dn_w_ids <= '0;
      dn_w_watch <= '0;
      dn_w_count <= '0;
    end else begin
      for (int id = 0; id < 2; id++) begin
        dn_rd_open[id] <= dn_rd_open[id] +
            CNT_W'(dn_ar_fire && (dn_ar_id == id[0])) -
            CNT_W'(dn_r_fire && dn.r_last && (dn.r_id[0] == id[0]));
        dn_wr_done[id] <= dn_wr_done[id] +
            CNT_W'(dn_w_fire && (w_head_id == id[0])) -
            CNT_W'(dn_b_fire && (dn.b_id[0] == id[0]));
      end

      // the watched read, and the reads of its ID ahead of it
      if (dn_ar_fire && dn.ar_len[0]) begin
        dn_rd_watched <= 1'b1;
        dn_rd_seen <= 1'b1;
        dn_rd_ahead <= dn_rd_open[rd_id] - CNT_W'(dn_r_fire && dn.r_last && (dn.r_id[0] == rd_id));
      end else if (dn_r_fire && dn.r_last && (dn.r_id[0] == rd_id)) begin
        if (dn_rd_head) begin
          dn_rd_watched <= 1'b0;
        end else if (dn_rd_ahead != '0) begin
          dn_rd_ahead <= dn_rd_ahead - 1'b1;
        end
      end
      if (dn_r_fire && dn_rd_head) begin
        dn_rd_second <= !dn.r_last;
      end

      // the watched write, and the writes of its ID with data in ahead of it
      if (dn_w_fire && w_head_watch) begin
        dn_wr_watched_done <= 1'b1;
        dn_wr_ahead <= dn_wr_done[wr_id] - CNT_W'(dn_b_fire && (dn.b_id[0] == wr_id));
      end else if (dn_b_fire && (dn.b_id[0] == wr_id)) begin
        if (dn_wr_head) begin
          dn_wr_watched_done <= 1'b0;
        end else if (dn_wr_ahead != '0) begin
          dn_wr_ahead <= dn_wr_ahead - 1'b1;
        end
      end
      if (dn_aw_fire && dn.aw_addr[0]) begin
        dn_wr_watched <= 1'b1;
      end

      // AW IDs waiting for their W beat
      if (dn_w_fire) begin
        dn_w_ids   <= dn_w_ids >> 1;
        dn_w_watch <= dn_w_watch >> 1;
      end
      if (dn_aw_fire) begin
        dn_w_ids[dn_w_count-CNT_W'(dn_w_fire)]   <= dn_aw_id;
        dn_w_watch[dn_w_count-CNT_W'(dn_w_fire)] <= dn.aw_addr[0];
      end
      dn_w_count <= dn_w_count + CNT_W'(dn_aw_fire) - CNT_W'(dn_w_fire);
    end
  end

  // upstream counts per ID
  logic up_r_fire;
  logic up_b_fire;
  logic [1:0][CNT_W-1:0] rd_open;
  logic [1:0][CNT_W-1:0] wr_open;
  logic up_rd_second;

  assign up_r_fire = up_r_valid && r_ready_i;
  assign up_b_fire = up_b_valid && b_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_open[0] <= '0;
      rd_open[1] <= '0;
      wr_open[0] <= '0;
      wr_open[1] <= '0;
    end else begin
      for (int id = 0; id < 2; id++) begin
        rd_open[id] <= rd_open[id] + CNT_W'(new_fire[0] && (ar_id_i == id[0])) -
            CNT_W'(up_r_fire && up_r_last && (up_r_id[0] == id[0]));
        wr_open[id] <= wr_open[id] + CNT_W'(new_fire[1] && (aw_id_i == id[0])) -
            CNT_W'(up_b_fire && (up_b_id[0] == id[0]));
      end
    end
  end

  // watched read: its ID and the reads of that ID still owed ahead of it
  logic rd_head;
  assign rd_head = rd_track && (rd_ahead == '0) && (up_r_id[0] == rd_id);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_picked <= 1'b0;
      rd_track <= 1'b0;
      rd_id <= 1'b0;
      rd_ahead <= '0;
      up_rd_second <= 1'b0;
    end else begin
      if (new_fire[0] && rd_mark) begin
        rd_picked <= 1'b1;
        rd_track <= 1'b1;
        rd_id <= ar_id_i;
        rd_ahead <= rd_open[ar_id_i] - CNT_W'(up_r_fire && up_r_last && (up_r_id[0] == ar_id_i));
      end else if (up_r_fire && up_r_last && (up_r_id[0] == rd_id) && rd_track) begin
        if (rd_ahead == '0) begin
          rd_track <= 1'b0;
        end else begin
          rd_ahead <= rd_ahead - 1'b1;
        end
      end
      if (up_r_fire && rd_head) begin
        up_rd_second <= !up_r_last;
      end
    end
  end

  // watched write: the B responses of its ID owed ahead of it, counted where they enter the
  // response buffer
  logic b_in;
  logic [ID_W-1:0] b_in_id;
  logic b_in_watched;
  logic wr_head;

  assign b_in = wr_err_take || b_done;
  assign b_in_id = wr_err_take ? wr_err_id : b_id;
  assign b_in_watched = wr_err_take ? (wr_track && u_order.wr_err_index == wr_index) :
      (dn.b_resp == 2'b01);
  assign wr_head = wr_track && (wr_ahead == '0);

  logic [1:0][CNT_W-1:0] b_owed;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_owed[0] <= '0;
      b_owed[1] <= '0;
    end else begin
      for (int id = 0; id < 2; id++) begin
        b_owed[id] <= b_owed[id] + CNT_W'(new_fire[1] && (aw_id_i == id[0])) -
            CNT_W'(b_in && (b_in_id[0] == id[0]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_picked <= 1'b0;
      wr_track <= 1'b0;
      wr_id <= 1'b0;
      wr_ahead <= '0;
      wr_index <= '0;
      wr_passed <= 1'b0;
    end else begin
      if (new_fire[1] && wr_mark) begin
        wr_picked <= 1'b1;
        wr_track <= 1'b1;
        wr_id <= aw_id_i;
        wr_index <= new_index[1];
        wr_passed <= 1'b0;
        wr_ahead <= b_owed[aw_id_i] - CNT_W'(b_in && (b_in_id[0] == aw_id_i));
      end else if (wr_track) begin
        if (dispatched[wr_index] || term[wr_index]) begin
          wr_passed <= 1'b1;
        end
        if (b_in && (b_in_id[0] == wr_id)) begin
          if (wr_ahead == '0) begin
            wr_track <= 1'b0;
          end else begin
            wr_ahead <= wr_ahead - 1'b1;
          end
        end
      end
    end
  end

  // every response answers an accepted transaction of its ID
  a_r_owed :
  assert property (@(posedge clk_i) !initialized || !up_r_valid ||
      (up_r_id[ID_W-1:1] == '0 && rd_open[up_r_id[0]] != '0));

  a_b_owed :
  assert property (@(posedge clk_i) !initialized || !up_b_valid ||
      (up_b_id[ID_W-1:1] == '0 && wr_open[up_b_id[0]] != '0));

  // read bursts of an ID leave in AR order: the watched burst of two beats comes exactly when
  // every earlier read of its ID has finished, error bursts included
  a_r_order :
  assert property (@(posedge clk_i) !initialized || !up_r_fire ||
      (rd_head ? (up_rd_second == up_r_last) : (up_r_last && !(rd_track && up_r_id[0] == rd_id &&
      up_rd_second))));

  // B responses of an ID enter the buffer in AW order, a local error included
  a_b_order :
  assert property (@(posedge clk_i) !initialized || !b_in ||
      (b_in_watched == (wr_head && b_in_id[0] == wr_id)));

  // the downstream slave never sees a read or a write twice
  a_dn_rd_once :
  assert property (@(posedge clk_i) !initialized || !dn_ar_fire || !dn.ar_len[0] ||
      (rd_track && !dn_rd_seen));

  a_dn_wr_once :
  assert property (@(posedge clk_i) !initialized || !dn_aw_fire || !dn.aw_addr[0] ||
      (wr_track && !dn_wr_watched));

  // writes go downstream in AW order
  a_aw_order :
  assert property (@(posedge clk_i) !initialized || !dn_aw_fire || !dn.aw_addr[1] || !wr_track ||
      wr_passed || dispatched[wr_index] || term[wr_index]);

endmodule
