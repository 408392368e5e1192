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
  logic             rd_waited;
  logic [IDX_W-1:0] rd_index;
  logic             wr_picked;
  logic             wr_track;
  logic             wr_id;
  logic [CNT_W-1:0] wr_ahead;
  logic             wr_waited;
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
  logic rd_err_hint;
  logic rd_err_take;
  logic rd_err_sent;
  logic [ID_W-1:0] rd_err_sent_id;
  logic wr_err_valid;
  logic [ID_W-1:0] wr_err_id;
  logic wr_err_hint;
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
  logic up_r_user;
  logic up_b_valid;
  logic [ID_W-1:0] up_b_id;
  logic [1:0] up_b_resp;
  logic up_b_user;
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
      .lookup_next_valid_o(),
      .lookup_next_query_o(lookup_query),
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
      .rd_err_hint_o      (rd_err_hint),
      .rd_err_take_i      (rd_err_take),
      .rd_err_sent_i      (rd_err_sent),
      .rd_err_sent_id_i   (rd_err_sent_id),
      .wr_err_valid_o     (wr_err_valid),
      .wr_err_id_o        (wr_err_id),
      .wr_err_hint_o      (wr_err_hint),
      .wr_err_take_i      (wr_err_take),
      .sent_o             (dispatched),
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
      .up_r_user_o     (up_r_user),
      .up_r_last_o     (up_r_last),
      .up_b_valid_o    (up_b_valid),
      .up_b_ready_i    (b_ready_i),
      .up_b_id_o       (up_b_id),
      .up_b_resp_o     (up_b_resp),
      .up_b_user_o     (up_b_user),
      .rd_err_valid_i  (rd_err_valid),
      .rd_err_id_i     (rd_err_id),
      .rd_err_len_i    (rd_err_len),
      .rd_err_hint_i   (rd_err_hint),
      .rd_err_take_o   (rd_err_take),
      .rd_err_sent_o   (rd_err_sent),
      .rd_err_sent_id_o(rd_err_sent_id),
      .wr_err_valid_i  (wr_err_valid),
      .wr_err_id_i     (wr_err_id),
      .wr_err_hint_i   (wr_err_hint),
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
      rd_waited <= 1'b0;
      rd_index <= '0;
      up_rd_second <= 1'b0;
    end else begin
      if (new_fire[0] && rd_mark) begin
        rd_picked <= 1'b1;
        rd_track <= 1'b1;
        rd_id <= ar_id_i;
        rd_index <= new_index[0];
        rd_ahead <= rd_open[ar_id_i] - CNT_W'(up_r_fire && up_r_last && (up_r_id[0] == ar_id_i));
        rd_waited <= rd_open[ar_id_i] != CNT_W'(up_r_fire && up_r_last && (up_r_id[0] == ar_id_i));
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
      wr_waited <= 1'b0;
    end else begin
      if (new_fire[1] && wr_mark) begin
        wr_picked <= 1'b1;
        wr_track <= 1'b1;
        wr_id <= aw_id_i;
        wr_index <= new_index[1];
        wr_passed <= 1'b0;
        wr_ahead <= b_owed[aw_id_i] - CNT_W'(b_in && (b_in_id[0] == aw_id_i));
        wr_waited <= b_owed[aw_id_i] != CNT_W'(b_in && (b_in_id[0] == aw_id_i));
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

  // Invariants that tie the trackers and the slave model to the state of the units. They are
  // proved with the properties, and the ones on the units alone also run in simulation. Each
  // vector holds one bit a clause, so that a failed induction step names the clause.
  localparam logic [2:0] ST_LOOKUP = 3'd0;
  localparam logic [2:0] ST_WAIT = 3'd1;
  localparam logic [2:0] ST_ISSUED = 3'd3;
  localparam logic [2:0] ST_NEW = 3'd6;
  localparam logic [2:0] ST_ERROR = 3'd5;

  logic [DEPTH-1:0]            tbl_valid;
  logic [DEPTH-1:0]            tbl_write;
  logic [DEPTH-1:0]            tbl_id;
  logic [DEPTH-1:0]            tbl_staged;
  logic [DEPTH-1:0]            tbl_issued;
  logic [DEPTH-1:0]            tbl_sent;
  logic [DEPTH-1:0]            tbl_passed;
  logic [DEPTH-1:0][      2:0] tbl_state;
  logic [DEPTH-1:0][DEPTH-1:0] tbl_dep_id;
  logic [DEPTH-1:0][DEPTH-1:0] tbl_dep_write;

  assign tbl_valid  = u_order.valid_q;
  assign tbl_write  = u_order.write_q;
  assign tbl_issued = u_order.issued;
  assign tbl_sent   = dispatched;
  assign tbl_passed = u_order.passed;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      tbl_id[i] = u_order.ax_view[i].attr.id[0];
      tbl_state[i] = u_order.state_q[i];
      tbl_dep_id[i] = u_order.dep_id_q[i];
      tbl_dep_write[i] = u_order.dep_write_q[i];
      tbl_staged[i] = 1'b0;
      for (int ch = 0; ch < 2; ch++) begin
        tbl_staged[i] |= u_order.staged_q[ch] && (u_order.staged_index_q[ch] == IDX_W'(i));
      end
    end
  end

  // legal states, and staged entries
  logic [4:0] inv_state;
  always_comb begin
    inv_state = '1;
    inv_state[0] = ((u_order.staged_q == u_order.late_q) &&
        ((u_order.late_fast_q & ~u_order.staged_q) == '0) &&
        !(u_order.staged_q[0] && u_order.staged_q[1] &&
          (u_order.staged_index_q[0] == u_order.staged_index_q[1])));
    for (int ch = 0; ch < 2; ch++) begin
      for (int i = 0; i < DEPTH; i++) begin
        inv_state[0] &= u_order.staged_entry_q[ch][i] == (u_order.staged_index_q[ch] == IDX_W'(i));
      end
      if (u_order.staged_q[ch]) begin
        inv_state[1] &= tbl_valid[u_order.staged_index_q[ch]] &&
            (tbl_write[u_order.staged_index_q[ch]] == ch[0]) &&
            (tbl_state[u_order.staged_index_q[ch]] == ST_NEW);
      end
    end
    for (int i = 0; i < DEPTH; i++) begin
      inv_state[2] &= (tbl_state[i] != 3'd7);
      inv_state[3] &= (tbl_state[i] != ST_NEW) || (tbl_valid[i] && tbl_staged[i]);
      inv_state[4] &= !(tbl_valid[i] && tbl_write[i] && (tbl_state[i] == ST_ERROR));
    end
  end

  // dependencies: only toward older valid entries, a total order within a channel and ID,
  // and toward nothing that is still staged
  logic [8:0] inv_dep;
  always_comb begin
    inv_dep = '1;
    for (int i = 0; i < DEPTH; i++) begin
      inv_dep[0] &= tbl_valid[i] || (tbl_dep_id[i] == '0);
      inv_dep[1] &= !tbl_dep_id[i][i] && !tbl_dep_write[i][i];
      inv_dep[2] &= !(tbl_valid[i] && !tbl_write[i]) || (tbl_dep_write[i] == '0);
      for (int j = 0; j < DEPTH; j++) begin
        if (tbl_dep_id[i][j]) begin
          inv_dep[3] &= tbl_valid[j] && !tbl_staged[j] && (tbl_write[j] == tbl_write[i]) &&
              (tbl_id[j] == tbl_id[i]) && (!tbl_write[i] || tbl_dep_write[i][j]);
        end
        if (tbl_dep_write[i][j]) begin
          inv_dep[4] &= tbl_valid[j] && tbl_write[j] && !tbl_staged[j];
        end
        if (tbl_valid[i] && tbl_valid[j] && (i != j) && (tbl_write[i] == tbl_write[j])) begin
          if (tbl_id[i] == tbl_id[j]) begin
            inv_dep[5] &= tbl_dep_id[i][j] != tbl_dep_id[j][i];
          end
          if (tbl_write[i]) begin
            inv_dep[6] &= tbl_dep_write[i][j] != tbl_dep_write[j][i];
          end
        end
        for (int k = 0; k < DEPTH; k++) begin
          inv_dep[7] &= !(tbl_dep_id[i][j] && tbl_dep_id[j][k]) || tbl_dep_id[i][k];
          inv_dep[8] &= !(tbl_dep_write[i][j] && tbl_dep_write[j][k]) || tbl_dep_write[i][k];
        end
      end
    end
  end

  // issued entries wait for nothing, and leave the table oldest first
  logic [1:0] inv_issued;
  always_comb begin
    inv_issued = '1;
    for (int i = 0; i < DEPTH; i++) begin
      if (tbl_issued[i]) begin
        inv_issued[0] &= ((tbl_dep_id[i] & ~tbl_issued) == '0) &&
            ((tbl_dep_write[i] & ~tbl_passed) == '0);
      end
      if (tbl_valid[i] && (tbl_state[i] == ST_ERROR)) begin
        inv_issued[1] &= tbl_dep_id[i] == '0;
      end
    end
  end

  // Issued transactions of each channel and ID: the one in the downstream address register
  // and those the slave holds, read bursts not yet ended and writes without their B.
  logic [1:0][CNT_W-1:0] tbl_rd_count;
  logic [1:0][CNT_W-1:0] tbl_wr_count;
  logic [1:0][CNT_W-1:0] tbl_rd_issued;
  logic [1:0][CNT_W-1:0] tbl_wr_issued;
  logic [1:0][CNT_W-1:0] tbl_rd_error;
  logic [1:0][CNT_W-1:0] dn_aw_waiting;
  logic [1:0][CNT_W-1:0] skid_r_last;
  logic [1:0][CNT_W-1:0] skid_r_error;
  logic [1:0][CNT_W-1:0] skid_b;
  logic [1:0] dn_reg_id;

  assign dn_reg_id = {dn.aw_id[0], dn.ar_id[0]};

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      tbl_rd_count[b]  = '0;
      tbl_wr_count[b]  = '0;
      tbl_rd_issued[b] = '0;
      tbl_wr_issued[b] = '0;
      tbl_rd_error[b]  = '0;
      dn_aw_waiting[b] = '0;
      for (int i = 0; i < DEPTH; i++) begin
        if (tbl_valid[i] && (tbl_id[i] == b[0])) begin
          if (tbl_write[i]) begin
            tbl_wr_count[b] += 1'b1;
            tbl_wr_issued[b] += CNT_W'(tbl_sent[i]);
          end else begin
            tbl_rd_count[b] += 1'b1;
            tbl_rd_issued[b] += CNT_W'(tbl_sent[i]);
            tbl_rd_error[b] += CNT_W'(tbl_state[i] == ST_ERROR);
          end
        end
        if ((CNT_W'(i) < dn_w_count) && (dn_w_ids[i] == b[0])) begin
          dn_aw_waiting[b] += 1'b1;
        end
      end
      skid_r_last[b] = CNT_W'(u_error_resp.u_r_skid.main_valid &&
          u_error_resp.u_r_skid.main_data.last && !u_error_resp.u_r_skid.main_data.err &&
          (u_error_resp.u_r_skid.main_data.id[0] == b[0])) +
          CNT_W'(u_error_resp.u_r_skid.spare_valid &&
          u_error_resp.u_r_skid.spare_data.last && !u_error_resp.u_r_skid.spare_data.err &&
          (u_error_resp.u_r_skid.spare_data.id[0] == b[0]));
      skid_r_error[b] = CNT_W'(u_error_resp.u_r_skid.main_valid &&
          u_error_resp.u_r_skid.main_data.last && u_error_resp.u_r_skid.main_data.err &&
          (u_error_resp.u_r_skid.main_data.id[0] == b[0])) +
          CNT_W'(u_error_resp.u_r_skid.spare_valid &&
          u_error_resp.u_r_skid.spare_data.last && u_error_resp.u_r_skid.spare_data.err &&
          (u_error_resp.u_r_skid.spare_data.id[0] == b[0])) +
          CNT_W'(u_error_resp.err_active_q && (u_error_resp.err_id_q[0] == b[0]));
      skid_b[b] = CNT_W'(u_error_resp.u_b_skid.main_valid &&
          (u_error_resp.u_b_skid.main_data.id[0] == b[0])) +
          CNT_W'(u_error_resp.u_b_skid.spare_valid &&
          (u_error_resp.u_b_skid.spare_data.id[0] == b[0]));
    end
  end

  // the sums are taken wider than the counters, so that no wrapped sum matches
  function automatic logic [7:0] wide(input logic [CNT_W-1:0] value);
    return 8'(value);
  endfunction

  logic [15:0] inv_counts;
  always_comb begin
    inv_counts = '1;
    inv_counts[0] =
        !(u_error_resp.u_r_skid.main_valid && (u_error_resp.u_r_skid.main_data.id >> 1) != '0) &&
        !(u_error_resp.u_r_skid.spare_valid && (u_error_resp.u_r_skid.spare_data.id >> 1) != '0) &&
        !(u_error_resp.u_b_skid.main_valid && (u_error_resp.u_b_skid.main_data.id >> 1) != '0) &&
        !(u_error_resp.u_b_skid.spare_valid && (u_error_resp.u_b_skid.spare_data.id >> 1) != '0) &&
        !(u_error_resp.err_active_q && (u_error_resp.err_id_q >> 1) != '0) &&
        !(dn.ar_valid && (dn.ar_len >> 1) != '0) &&
        (!u_error_resp.err_active_q || (u_error_resp.err_left_q <= LEN_W'(1)));
    for (int i = 0; i < DEPTH; i++) begin
      inv_counts[0] &= !tbl_valid[i] || (((u_order.ax_view[i].attr.id >> 1) == '0) &&
          ((u_order.ax_view[i].attr.len >> 1) == '0));
    end
    inv_counts[1] = (dn_w_count <= CNT_W'(DEPTH)) &&
        (!u_error_resp.u_r_skid.spare_valid || u_error_resp.u_r_skid.main_valid) &&
        (!u_error_resp.u_b_skid.spare_valid || u_error_resp.u_b_skid.main_valid);
    for (int ch = 0; ch < 2; ch++) begin
      if (u_order.late_fast_q[ch]) begin
        inv_counts[2+ch] = u_downstream.valid_q[ch] &&
            (dn_reg_id[ch] == tbl_id[u_order.staged_index_q[ch]]);
      end
    end
    for (int b = 0; b < 2; b++) begin
      inv_counts[4+b] = (rd_open[b] <= CNT_W'(DEPTH + 2)) && (wr_open[b] <= CNT_W'(DEPTH + 2)) &&
          (dn_rd_open[b] <= CNT_W'(DEPTH)) && (dn_wr_done[b] <= CNT_W'(DEPTH)) &&
          (b_owed[b] <= CNT_W'(DEPTH)) && (rd_ahead <= CNT_W'(DEPTH + 2)) &&
          (wr_ahead <= CNT_W'(DEPTH)) && (dn_rd_ahead <= CNT_W'(DEPTH)) &&
          (dn_wr_ahead <= CNT_W'(DEPTH));
      inv_counts[6+b] = wide(rd_open[b]) == wide(tbl_rd_count[b]) + wide(skid_r_last[b]);
      inv_counts[8+b] = (wide(wr_open[b]) == wide(tbl_wr_count[b]) + wide(skid_b[b])) &&
          (b_owed[b] == tbl_wr_count[b]);
      inv_counts[10+b] = wide(tbl_rd_issued[b]) ==
          wide(dn_rd_open[b]) + 8'(u_downstream.valid_q[0] && (dn_reg_id[0] == b[0]));
      inv_counts[12+b] = wide(tbl_wr_issued[b]) == wide(dn_aw_waiting[b]) + wide(dn_wr_done[b]) +
          8'(u_downstream.valid_q[1] && (dn_reg_id[1] == b[0]));
      inv_counts[14+b] = (tbl_rd_error[b] == skid_r_error[b]) &&
          (u_error_resp.open_q[b] == (dn_rd_second && (rd_id == b[0])));
    end
  end

  // open bursts and the beats in the read response buffer
  logic [2:0] inv_bursts;
  always_comb begin
    inv_bursts = '1;
    inv_bursts[0] = (!dn_rd_second || (dn_rd_watched && (dn_rd_ahead == '0)));
    inv_bursts[1] &= !u_error_resp.u_r_skid.main_valid || u_error_resp.u_r_skid.main_data.last ||
        (u_error_resp.u_r_skid.main_data.err ?
         (u_error_resp.err_active_q &&
          (u_error_resp.err_id_q[0] == u_error_resp.u_r_skid.main_data.id[0])) ||
         (u_error_resp.u_r_skid.spare_valid && u_error_resp.u_r_skid.spare_data.err &&
          u_error_resp.u_r_skid.spare_data.last &&
          (u_error_resp.u_r_skid.spare_data.id[0] == u_error_resp.u_r_skid.main_data.id[0])) :
         u_error_resp.open_q[u_error_resp.u_r_skid.main_data.id[0]] ||
         (u_error_resp.u_r_skid.spare_valid && !u_error_resp.u_r_skid.spare_data.err &&
          u_error_resp.u_r_skid.spare_data.last &&
          (u_error_resp.u_r_skid.spare_data.id[0] == u_error_resp.u_r_skid.main_data.id[0])));
    inv_bursts[2] &= !u_error_resp.u_r_skid.spare_valid || u_error_resp.u_r_skid.spare_data.last ||
        (u_error_resp.u_r_skid.spare_data.err ?
         (u_error_resp.err_active_q &&
          (u_error_resp.err_id_q[0] == u_error_resp.u_r_skid.spare_data.id[0])) :
         u_error_resp.open_q[u_error_resp.u_r_skid.spare_data.id[0]]);
  end

  i_state :
  assert property (@(posedge clk_i) !initialized || !rst_ni || (&inv_state));

  i_dep :
  assert property (@(posedge clk_i) !initialized || !rst_ni || (&inv_dep));

  i_issued :
  assert property (@(posedge clk_i) !initialized || !rst_ni || (&inv_issued));

  i_counts :
  assert property (@(posedge clk_i) !initialized || !rst_ni || (&inv_counts));

  i_bursts :
  assert property (@(posedge clk_i) !initialized || !rst_ni || (&inv_bursts));

  // the watched read: its entry, the slave's view of it and its beats in the response buffer
  logic [DEPTH-1:0] tbl_long;
  logic rd_live;
  logic [CNT_W-1:0] rd_older;
  logic skid_main_rd;
  logic skid_spare_rd;
  logic rd_first_started;
  logic rd_first_in_skid;
  logic [19:0] inv_watched_rd;

  always_comb begin
    rd_older = '0;
    for (int i = 0; i < DEPTH; i++) begin
      tbl_long[i] = tbl_valid[i] && !tbl_write[i] && u_order.ax_view[i].attr.len[0];
      rd_older += CNT_W'(u_order.dep_id_q[rd_index][i]);
    end
    rd_live = rd_track && tbl_long[rd_index];
    skid_main_rd = u_error_resp.u_r_skid.main_valid &&
        (u_error_resp.u_r_skid.main_data.id[0] == rd_id);
    skid_spare_rd = u_error_resp.u_r_skid.spare_valid &&
        (u_error_resp.u_r_skid.spare_data.id[0] == rd_id);

    inv_watched_rd = '1;
    inv_watched_rd[0] = (!rd_track || rd_picked) && (!dn_rd_seen || rd_picked) &&
        (!up_rd_second || rd_track);
    for (int i = 0; i < DEPTH; i++) begin
      inv_watched_rd[1] &= !tbl_long[i] || (rd_track && (IDX_W'(i) == rd_index));
    end
    inv_watched_rd[2] = !(dn.ar_valid && dn.ar_len[0]) ||
        (rd_live && tbl_sent[rd_index] && !dn_rd_seen && (dn.ar_id[0] == rd_id));
    inv_watched_rd[3] = !(rd_live && tbl_sent[rd_index] && !dn_rd_seen) ||
        (dn.ar_valid && dn.ar_len[0]);
    inv_watched_rd[4] = dn_rd_watched == (rd_live && dn_rd_seen);
    inv_watched_rd[5] = !dn_rd_watched || (dn_rd_ahead == rd_older);
    inv_watched_rd[6] = !rd_live || (wide(rd_ahead) == wide(rd_older) + wide(skid_r_last[rd_id]));
    inv_watched_rd[7] = !(rd_track && !rd_live) || (rd_ahead == '0);
    inv_watched_rd[8] = !rd_live || ((tbl_id[rd_index] == rd_id) &&
        (!dn_rd_seen || tbl_sent[rd_index]));

    // every burst but the watched one has a single beat
    inv_watched_rd[9] = !u_error_resp.u_r_skid.main_valid ||
        u_error_resp.u_r_skid.main_data.last || (rd_track && skid_main_rd);
    inv_watched_rd[10] = !u_error_resp.u_r_skid.spare_valid ||
        u_error_resp.u_r_skid.spare_data.last || (rd_track && skid_spare_rd);
    inv_watched_rd[11] = !u_error_resp.err_active_q || (u_error_resp.err_left_q == '0) ||
        ((u_error_resp.err_left_q == LEN_W'(1)) && rd_live &&
         (tbl_state[rd_index] == ST_ERROR) && (u_error_resp.err_id_q[0] == rd_id));

    // the next beat of the watched ID, once nothing older is owed, is the watched one
    if (rd_track && (rd_ahead == '0)) begin
      if (skid_main_rd) begin
        inv_watched_rd[12] = u_error_resp.u_r_skid.main_data.last == up_rd_second;
        inv_watched_rd[13] = !skid_spare_rd || up_rd_second ||
            u_error_resp.u_r_skid.spare_data.last;
      end else if (skid_spare_rd) begin
        inv_watched_rd[14] = u_error_resp.u_r_skid.spare_data.last == up_rd_second;
      end
    end
    if (rd_track && (rd_ahead != '0)) begin
      inv_watched_rd[15] = !up_rd_second && (!skid_main_rd || u_error_resp.u_r_skid.main_data.last);
    end

    // where the first beat of the watched burst is
    rd_first_started = (dn_rd_watched && dn_rd_second) ||
        (rd_live && (tbl_state[rd_index] == ST_ERROR) &&
         !(u_error_resp.err_active_q && (u_error_resp.err_left_q == LEN_W'(1))));
    rd_first_in_skid = (skid_main_rd && !u_error_resp.u_r_skid.main_data.last) ||
        (skid_spare_rd && !u_error_resp.u_r_skid.spare_data.last);
    inv_watched_rd[16] = !rd_live || (rd_first_started == (up_rd_second || rd_first_in_skid));
    inv_watched_rd[17] = !(up_rd_second && rd_first_in_skid);

    // the watched burst has ended downstream, and its last beat waits in the buffer
    if (rd_track && !rd_live) begin
      inv_watched_rd[18] = dn_rd_seen && !dn_rd_watched &&
          ((skid_main_rd && u_error_resp.u_r_skid.main_data.last &&
            !u_error_resp.u_r_skid.main_data.err) ||
           (skid_spare_rd && u_error_resp.u_r_skid.spare_data.last &&
            !u_error_resp.u_r_skid.spare_data.err));
      inv_watched_rd[19] = up_rd_second || (skid_main_rd && !u_error_resp.u_r_skid.main_data.last &&
          skid_spare_rd && u_error_resp.u_r_skid.spare_data.last);
    end
  end

  i_watched_rd :
  assert property (@(posedge clk_i) !initialized || !rst_ni || (&inv_watched_rd));

  // the watched write: its entry, the slave's view of it, and the writes accepted after it
  logic [DEPTH-1:0] tbl_marked;
  logic [DEPTH-1:0] tbl_later;
  logic wr_live;
  logic [CNT_W-1:0] wr_older;
  logic [CNT_W-1:0] dn_w_watch_count;
  logic [CNT_W-1:0] dn_w_before;
  logic [15:0] inv_watched_wr;

  always_comb begin
    wr_older = '0;
    dn_w_watch_count = '0;
    dn_w_before = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if ((CNT_W'(i) < dn_w_count) && (dn_w_watch_count == '0) && !dn_w_watch[i] &&
          (dn_w_ids[i] == wr_id)) begin
        dn_w_before += 1'b1;
      end
      tbl_marked[i] = tbl_valid[i] && tbl_write[i] && u_order.ax_view[i].addr[0];
      tbl_later[i]  = tbl_valid[i] && tbl_write[i] && u_order.ax_view[i].addr[1];
      wr_older += CNT_W'(u_order.dep_id_q[wr_index][i]);
      if ((CNT_W'(i) < dn_w_count) && dn_w_watch[i]) begin
        dn_w_watch_count += 1'b1;
      end
    end
    wr_live = wr_track && tbl_marked[wr_index];

    inv_watched_wr = '1;
    inv_watched_wr[0] = (!wr_track || wr_picked) && (!dn_wr_watched || wr_picked) &&
        (!wr_track || wr_live);
    for (int i = 0; i < DEPTH; i++) begin
      inv_watched_wr[1] &= !tbl_marked[i] || (wr_track && (IDX_W'(i) == wr_index));
      inv_watched_wr[2] &= !tbl_later[i] || (wr_picked && !tbl_marked[i]);
      inv_watched_wr[3] &= !(tbl_later[i] && wr_live && !tbl_passed[wr_index]) ||
          tbl_dep_write[i][wr_index];
      inv_watched_wr[4] &= !((CNT_W'(i) < dn_w_count) && dn_w_watch[i]) || (dn_w_ids[i] == wr_id);
    end
    inv_watched_wr[5] = !(dn.aw_valid && dn.aw_addr[0]) ||
        (wr_live && tbl_sent[wr_index] && !dn_wr_watched && (dn.aw_id[0] == wr_id));
    inv_watched_wr[6] = !(wr_live && tbl_sent[wr_index] && !dn_wr_watched) ||
        (dn.aw_valid && dn.aw_addr[0]);
    inv_watched_wr[7] = !(dn.aw_valid && dn.aw_addr[1]) || !wr_track || wr_passed ||
        tbl_sent[wr_index] || term[wr_index];
    inv_watched_wr[8] = !(dn.aw_valid && dn.aw_addr[0] && dn.aw_addr[1]);
    inv_watched_wr[9] = (dn_w_watch_count <= CNT_W'(1)) &&
        ((dn_w_watch_count == CNT_W'(1)) == (wr_live && dn_wr_watched && !dn_wr_watched_done));
    inv_watched_wr[10] = !dn_wr_watched_done || (wr_live && dn_wr_watched);
    inv_watched_wr[11] = !dn_wr_watched_done || (dn_wr_ahead == wr_older);
    inv_watched_wr[12] = !wr_track || (wr_ahead == wr_older);
    inv_watched_wr[13] = !wr_live || ((tbl_id[wr_index] == wr_id) &&
        (!dn_wr_watched || tbl_sent[wr_index]));
    inv_watched_wr[14] = (dn_w_watch_count == '0) ||
        (wide(wr_older) == wide(dn_w_before) + wide(dn_wr_done[wr_id]));
    inv_watched_wr[15] = !(dn.aw_valid && dn.aw_addr[0]) ||
        (wide(wr_older) == wide(dn_aw_waiting[wr_id]) + wide(dn_wr_done[wr_id]));
  end

  i_watched_wr :
  assert property (@(posedge clk_i) !initialized || !rst_ni || (&inv_watched_wr));

  // an entry that allocated a miss-buffer slot holds it while it waits, so one owner a slot
  logic [DEPTH-1:0] tbl_owner_wait;
  logic [3:0] inv_slots;
  always_comb begin
    inv_slots = '1;
    for (int i = 0; i < DEPTH; i++) begin
      tbl_owner_wait[i] = tbl_valid[i] && (tbl_state[i] == ST_WAIT) && u_order.owner_q[i];
    end
    inv_slots[0] = ((u_order.lookup_grant & (u_order.lookup_grant - 1'b1)) == '0) &&
        (u_order.lookup_any == (u_order.lookup_grant != '0));
    for (int i = 0; i < DEPTH; i++) begin
      inv_slots[1] &= !u_order.lookup_grant[i] || (tbl_valid[i] && (tbl_state[i] == ST_LOOKUP));
      inv_slots[2] &= !tbl_owner_wait[i] || u_slot_env.slot_busy_q[u_order.slot_q[i]];
      for (int j = 0; j < DEPTH; j++) begin
        inv_slots[3] &= !(tbl_owner_wait[i] && tbl_owner_wait[j] && (i != j)) ||
            (u_order.slot_q[i] != u_order.slot_q[j]);
      end
    end
  end

  i_slots :
  assert property (@(posedge clk_i) !initialized || !rst_ni || (&inv_slots));

  // the downstream address register holds the newest transaction of its channel (of its ID for
  // reads) that has left the issue stage
  logic [1:0] dn_reg_found;
  always_comb begin
    dn_reg_found = '0;
    for (int i = 0; i < DEPTH; i++) begin
      logic newest;
      newest = 1'b1;
      for (int j = 0; j < DEPTH; j++) begin
        newest &= !(tbl_sent[j] && (tbl_write[i] ? tbl_dep_write[j][i] : tbl_dep_id[j][i]));
      end
      if (tbl_valid[i] && tbl_sent[i] && newest) begin
        dn_reg_found[0] |= !tbl_write[i] && (tbl_id[i] == dn_reg_id[0]) &&
            (u_order.ax_view[i].attr.len[0] == dn.ar_len[0]);
        dn_reg_found[1] |= tbl_write[i] && (tbl_id[i] == dn_reg_id[1]) &&
            (u_order.ax_view[i].addr[1:0] == dn.aw_addr[1:0]);
      end
    end
  end

  i_dn_reg :
  assert property (@(posedge clk_i) !initialized || !rst_ni ||
      ((u_downstream.valid_q & ~dn_reg_found) == '0));

  // The issue stage holds one issued entry of its channel, the newest issued one of its ID (of
  // the channel for writes). A write is never staged beside one loaded at its handshake, and a
  // read only beside one of another ID. The hold of the readies is set only behind a staged entry.
  logic [3:0] inv_stage;
  always_comb begin
    inv_stage = '1;
    for (int ch = 0; ch < 2; ch++) begin
      inv_stage[0] &= ((u_order.stage_entry[ch] & (u_order.stage_entry[ch] - 1'b1)) == '0) &&
          (u_order.stage_valid[ch] == (u_order.stage_entry[ch] != '0)) &&
          !(ch[0] && u_order.stage_valid[ch] && u_order.late_fast_q[ch]) &&
          (!u_order.accept_hold[ch] || u_order.stage_valid[ch]);
      for (int i = 0; i < DEPTH; i++) begin
        if (u_order.stage_entry[ch][i]) begin
          inv_stage[3] &= !u_order.late_fast_q[ch] ||
              (tbl_id[i] != tbl_id[u_order.staged_index_q[ch]]);
          inv_stage[1] &= tbl_valid[i] && (tbl_write[i] == ch[0]) &&
              (tbl_state[i] == ST_ISSUED) && !tbl_staged[i];
          for (int j = 0; j < DEPTH; j++) begin
            inv_stage[2] &= !(tbl_issued[j] && (tbl_write[i] ? tbl_dep_write[j][i] :
                                                 tbl_dep_id[j][i]));
          end
        end
      end
    end
  end

  i_stage :
  assert property (@(posedge clk_i) !initialized || !rst_ni || (&inv_stage));

  // A staged entry yields when a handshake of its channel takes the cycle in which it would have
  // been loaded. It then takes the register in the next cycle, or later only while the register
  // is full, and its channel accepts no address until then.
  logic [1:0] yield_wait;
  logic [DEPTH-1:0] yield_entry[2];

  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (!rst_ni) begin
        yield_wait[ch] <= 1'b0;
      end else begin
        yield_wait[ch] <= (u_order.stage_valid[ch] && dn_room[ch] && new_fire[ch]) ||
            (yield_wait[ch] && !dn_room[ch]);
      end
      if (u_order.stage_valid[ch] && dn_room[ch] && new_fire[ch]) begin
        yield_entry[ch] <= u_order.stage_entry[ch];
      end
    end
  end

  logic [1:0] yield_bound_ok;
  logic [1:0] yield_ready_ok;
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      yield_bound_ok[ch] = !yield_wait[ch] ||
          (u_order.stage_valid[ch] && (u_order.stage_entry[ch] == yield_entry[ch]) &&
           (!dn_room[ch] || (dn_load[ch] && !dn_fast[ch])));
      yield_ready_ok[ch] = !yield_wait[ch] || !accept_room[ch];
    end
  end

  a_yield_bound :
  assert property (@(posedge clk_i) !initialized || !rst_ni || (&yield_bound_ok));

  a_yield_ready :
  assert property (@(posedge clk_i) !initialized || !rst_ni || (&yield_ready_ok));

  // the yield's part of the hold of the readies is the watched wait
  i_yield :
  assert property (@(posedge clk_i) !initialized || !rst_ni ||
      (yield_wait == u_order.u_issue.yield_q));

  // An answer whose owner is free to issue and misses a register with room in its arrival cycle
  // is held. The channel accepts no address in the next cycle, nor in the one after while the
  // entry has not been loaded, and with room in both cycles the entry is loaded in one of them.
  logic [1:0] answer_missed;
  logic [1:0] answer_first;
  logic [1:0] answer_second;
  logic [DEPTH-1:0] answer_first_entry[2];
  logic [DEPTH-1:0] answer_second_entry[2];
  logic [DEPTH-1:0] stage_taken[2];

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      answer_missed[ch] = (u_order.owner_direct[ch] != '0) && dn_room[ch] &&
          !u_order.u_issue.owner_bypass[ch];
      stage_taken[ch] = (u_order.stage_valid[ch] && dn_load[ch] && !dn_fast[ch]) ?
          u_order.stage_entry[ch] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (!rst_ni) begin
        answer_first[ch]  <= 1'b0;
        answer_second[ch] <= 1'b0;
      end else begin
        answer_first[ch] <= answer_missed[ch];
        answer_second[ch] <= answer_first[ch] && dn_room[ch] &&
            ((stage_taken[ch] & answer_first_entry[ch]) == '0);
      end
      answer_first_entry[ch]  <= u_order.owner_direct[ch];
      answer_second_entry[ch] <= answer_first_entry[ch];
    end
  end

  function automatic logic one_hot(input logic [DEPTH-1:0] bits);
    return (bits != '0) && ((bits & (bits - 1'b1)) == '0);
  endfunction

  logic [1:0] answer_bound_ok;
  logic [1:0] answer_ready_ok;
  logic answer_held_taken;
  always_comb begin
    answer_held_taken = answer_second[0] && dn_room[0] &&
        (stage_taken[0] == answer_second_entry[0]);
    for (int ch = 0; ch < 2; ch++) begin
      answer_bound_ok[ch] = !(answer_second[ch] && dn_room[ch]) ||
          (stage_taken[ch] == answer_second_entry[ch]);
      answer_ready_ok[ch] = !(answer_first[ch] || answer_second[ch]) || !accept_room[ch];
    end
  end

  a_answer_bound :
  assert property (@(posedge clk_i) !initialized || !rst_ni || (&answer_bound_ok));

  a_answer_ready :
  assert property (@(posedge clk_i) !initialized || !rst_ni || (&answer_ready_ok));

  // The held answer waits ready and alone in the table in the cycle after its arrival, or in the
  // stage, and in the stage in the cycle after that. Proved with the two properties only.
  logic [5:0] inv_answer;
  always_comb begin
    inv_answer = '1;
    for (int ch = 0; ch < 2; ch++) begin
      inv_answer[0] &= !u_order.u_issue.held_wait_q[ch] ||
          (u_order.stage_valid[ch] && one_hot(u_order.u_issue.held_entry_q[ch]) &&
           ((u_order.u_issue.held_entry_q[ch] & u_order.stage_entry[ch]) == '0));
      inv_answer[1] &= !u_order.u_issue.held_staged_q[ch] || u_order.stage_valid[ch];
      inv_answer[2] &= !answer_first[ch] || (one_hot(answer_first_entry[ch]) &&
          ((u_order.u_issue.held_wait_q[ch] &&
            (u_order.u_issue.held_entry_q[ch] == answer_first_entry[ch]) &&
            ((u_order.candidate[ch] & answer_first_entry[ch]) != '0)) ||
           (u_order.u_issue.held_staged_q[ch] &&
            (u_order.stage_entry[ch] == answer_first_entry[ch]))));
      inv_answer[3] &= !answer_second[ch] ||
          (u_order.u_issue.held_staged_q[ch] &&
           (u_order.stage_entry[ch] == answer_second_entry[ch]));
      inv_answer[4] &= !(answer_first[ch] && answer_second[ch]) ||
          (answer_first_entry[ch] != answer_second_entry[ch]);
      inv_answer[5] &= !u_order.u_issue.held_wait_q[ch] ||
          ((u_order.u_issue.held_entry_q[ch] & u_order.valid_q &
            (ch[0] ? u_order.write_q : ~u_order.write_q)) != '0);
    end
  end

  a_answer_inv :
  assert property (@(posedge clk_i) !initialized || !rst_ni || (&inv_answer));

  // Page-request hint. The watched read and write expect the hint of the last answer that their
  // entry took as owner of its miss-buffer slot, and a page-request answer terminates like a
  // fault.
  localparam logic [2:0] ST_TERM = 3'd4;

  logic rd_hint_exp;
  logic wr_hint_exp;
  logic rd_hint_known;
  logic wr_hint_known;
  logic answer_hint;
  logic rd_resume_kill;
  logic wr_resume_kill;

  assign answer_hint = rsp_status_i == TBU_PAGE_REQ;

  // the table writes an entry's hint at its own answer or at the RESUME that ends it, and never
  // clears it at allocation, so the hint is compared once one of these has happened
  assign rd_resume_kill = rd_live && u_order.valid_q[rd_index] &&
      (u_order.state_q[rd_index] == ST_WAIT) && resume_term_i && u_order.owner_q[rd_index] &&
      (u_order.slot_q[rd_index] == u_order.rsp_slot);
  assign wr_resume_kill = wr_live && u_order.valid_q[wr_index] &&
      (u_order.state_q[wr_index] == ST_WAIT) && resume_term_i && u_order.owner_q[wr_index] &&
      (u_order.slot_q[wr_index] == u_order.rsp_slot);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_hint_exp <= 1'b0;
      wr_hint_exp <= 1'b0;
      rd_hint_known <= 1'b0;
      wr_hint_known <= 1'b0;
    end else begin
      if (new_fire[0] && rd_mark) begin
        rd_hint_exp <= 1'b0;
        rd_hint_known <= 1'b0;
      end else if (rd_resume_kill) begin
        rd_hint_exp <= 1'b0;
        rd_hint_known <= 1'b1;
      end else if (rd_live && u_order.answer_wait[rd_index] && u_order.owner_q[rd_index]) begin
        rd_hint_exp <= answer_hint;
        rd_hint_known <= 1'b1;
      end
      if (new_fire[1] && wr_mark) begin
        wr_hint_exp <= 1'b0;
        wr_hint_known <= 1'b0;
      end else if (wr_resume_kill) begin
        wr_hint_exp <= 1'b0;
        wr_hint_known <= 1'b1;
      end else if (wr_live && u_order.answer_wait[wr_index] && u_order.owner_q[wr_index]) begin
        wr_hint_exp <= answer_hint;
        wr_hint_known <= 1'b1;
      end
    end
  end

  // RUSER and BUSER only on local errors: the slave model never answers SLVERR on B
  a_r_hint :
  assert property (@(posedge clk_i) !initialized || !up_r_valid || !up_r_user ||
      (u_error_resp.r_out.err && (up_r_resp == AXI_RESP_SLVERR)));

  a_b_hint :
  assert property (@(posedge clk_i) !initialized || !up_b_valid || !up_b_user ||
      (up_b_resp == AXI_RESP_SLVERR));

  // the watched read's error burst and the watched write's error B take the hint of their own
  // answer
  a_r_hint_watched :
  assert property (@(posedge clk_i) !initialized || !(rd_err_take && rd_live &&
      (u_order.rd_err_index == rd_index)) || (rd_err_hint == rd_hint_exp));

  a_b_hint_watched :
  assert property (@(posedge clk_i) !initialized || !(wr_err_take && b_in_watched) ||
      (wr_err_hint == wr_hint_exp));

  // every beat of a local burst carries the RUSER of its first beat
  logic r_open_q;
  logic r_open_hint_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_open_q <= 1'b0;
      r_open_hint_q <= 1'b0;
    end else if (up_r_fire && u_error_resp.r_out.err) begin
      r_open_q <= !up_r_last;
      r_open_hint_q <= up_r_user;
    end
  end

  a_r_hint_burst :
  assert property (@(posedge clk_i) !initialized || !(up_r_valid && r_open_q) ||
      (u_error_resp.r_out.err && (up_r_user == r_open_hint_q)));

  logic [8:0] inv_hint;
  always_comb begin
    inv_hint = '1;
    inv_hint[0] = !rd_live || !rd_hint_known || (u_order.hint_q[rd_index] == rd_hint_exp);
    inv_hint[1] = !wr_live || !wr_hint_known || (u_order.hint_q[wr_index] == wr_hint_exp);
    inv_hint[7] = !rd_live || (u_order.state_q[rd_index] != ST_TERM) || rd_hint_known;
    inv_hint[8] = !wr_live || (u_order.state_q[wr_index] != ST_TERM) || wr_hint_known;
    inv_hint[2] = (!u_error_resp.u_r_skid.main_valid || !u_error_resp.u_r_skid.main_data.hint ||
                   (u_error_resp.u_r_skid.main_data.err &&
                    (u_error_resp.u_r_skid.main_data.resp == AXI_RESP_SLVERR))) &&
        (!u_error_resp.u_r_skid.spare_valid || !u_error_resp.u_r_skid.spare_data.hint ||
         (u_error_resp.u_r_skid.spare_data.err &&
          (u_error_resp.u_r_skid.spare_data.resp == AXI_RESP_SLVERR)));
    inv_hint[3] = (!u_error_resp.u_b_skid.main_valid || !u_error_resp.u_b_skid.main_data.hint ||
                   (u_error_resp.u_b_skid.main_data.resp == AXI_RESP_SLVERR)) &&
        (!u_error_resp.u_b_skid.spare_valid || !u_error_resp.u_b_skid.spare_data.hint ||
         (u_error_resp.u_b_skid.spare_data.resp == AXI_RESP_SLVERR));

    // the next beat of an unfinished local burst is in the spare register or still to come
    inv_hint[4] = !(u_error_resp.u_r_skid.main_valid && u_error_resp.u_r_skid.main_data.err &&
                    !u_error_resp.u_r_skid.main_data.last) ||
        (u_error_resp.u_r_skid.spare_valid ?
         (u_error_resp.u_r_skid.spare_data.err &&
          (u_error_resp.u_r_skid.spare_data.hint == u_error_resp.u_r_skid.main_data.hint)) :
         (u_error_resp.err_active_q &&
          (u_error_resp.err_hint_q == u_error_resp.u_r_skid.main_data.hint)));
    inv_hint[5] = !(u_error_resp.u_r_skid.spare_valid && u_error_resp.u_r_skid.spare_data.err &&
                    !u_error_resp.u_r_skid.spare_data.last) ||
        (u_error_resp.err_active_q &&
         (u_error_resp.err_hint_q == u_error_resp.u_r_skid.spare_data.hint));
    inv_hint[6] = !r_open_q ||
        (u_error_resp.u_r_skid.main_valid ?
         (u_error_resp.u_r_skid.main_data.err &&
          (u_error_resp.u_r_skid.main_data.hint == r_open_hint_q)) :
         (u_error_resp.err_active_q && (u_error_resp.err_hint_q == r_open_hint_q)));
  end

  h_hint :
  assert property (@(posedge clk_i) !initialized || !rst_ni || (&inv_hint));

  // hard cases: the watched read or write completes behind an earlier one of its ID, from
  // downstream or as a local error, and a later write goes downstream behind the watched one
  logic rd_done_behind;
  logic wr_done_behind;
  assign rd_done_behind = initialized && rst_ni && up_r_fire && rd_head && up_r_last && rd_waited;
  assign wr_done_behind = initialized && rst_ni && b_in && b_in_watched && wr_waited;

  c_rd_behind :
  cover property (@(posedge clk_i) rd_done_behind && !u_error_resp.r_out.err);

  c_rd_err_behind :
  cover property (@(posedge clk_i) rd_done_behind && u_error_resp.r_out.err);

  c_wr_behind :
  cover property (@(posedge clk_i) wr_done_behind && !wr_err_take);

  c_wr_err_behind :
  cover property (@(posedge clk_i) wr_done_behind && wr_err_take);

  c_rd_hint_behind :
  cover property (@(posedge clk_i) rd_done_behind && u_error_resp.r_out.err && up_r_user);

  c_wr_hint_behind :
  cover property (@(posedge clk_i) wr_done_behind && wr_err_take && wr_err_hint);

  // a hit passes a staged read, and a yielded entry takes the register
  c_hit_past_stage :
  cover property (@(posedge clk_i) initialized && rst_ni && dn_fast[0] && u_order.stage_valid[0]);

  c_yield_taken :
  cover property (@(posedge clk_i) initialized && rst_ni && yield_wait[0] && dn_room[0]);

  // a held answer is loaded in the second cycle after its arrival
  c_answer_held :
  cover property (@(posedge clk_i) initialized && rst_ni && answer_held_taken);

  c_aw_behind :
  cover property (@(posedge clk_i) initialized && rst_ni && dn_aw_fire && dn.aw_addr[1] &&
      wr_track && wr_waited);

endmodule
