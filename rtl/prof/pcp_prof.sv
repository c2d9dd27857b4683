`include "pcp_assert.svh"

module pcp_prof
  import pcp_pkg::*;
  import pcp_prof_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // jobs from the queue
  input  logic                   job_valid_i,
  output logic                   job_ready_o,
  input  dec_token_t             job_i,

  // jobs to the front end, profile reference filled in
  output logic                   job_valid_o,
  input  logic                   job_ready_i,
  output dec_token_t             job_o,

  input  logic [JOB_SLOTS-1:0]   abort_i,
  input  logic                   flush_i,
  input  retire_t                retire_i,

  // mask read client
  output logic                   rd_req_valid_o,
  input  logic                   rd_req_ready_i,
  output dma_req_t               rd_req_o,
  output logic                   rd_cancel_o,
  input  logic                   rd_beat_valid_i,
  output logic                   rd_beat_ready_o,
  input  dma_rd_beat_t           rd_beat_i,

  // record port for the sequencer, RAM_RD_LAT cycles
  input  logic                   rec_rd_en_i,
  input  logic [REC_ADDR_W-1:0]  rec_rd_addr_i,
  output logic [REC_WORD_W-1:0]  rec_rd_data_o,

  // mask port for the selector, RAM_RD_LAT cycles
  input  logic                   mask_rd_en_i,
  input  logic [MASK_ADDR_W-1:0] mask_rd_addr_i,
  output logic [LANES-1:0]       mask_rd_data_o
);

  localparam int unsigned WORD_IDX_W = N_MAX_LOG2 - LANES_LOG2;
  localparam int unsigned LEVELS = N_MAX_LOG2 - LANES_LOG2;
  localparam int unsigned WEIGHT_W = N_MAX_LOG2 + 1;
  localparam int unsigned SLOT_WORD_W = $clog2(SLOT_REC_WORDS);

  typedef enum logic [2:0] {
    P_IDLE,
    P_LOOKUP,
    P_TAKE,
    P_MASK,
    P_WALK,
    P_OUT
  } prof_state_e;

  prof_state_e                state_q;
  dec_token_t                 tok_q;
  logic [PROF_SLOTS-1:0]      taken_q;
  logic [PROF_SLOTS-1:0][1:0] order_q;
  logic [2:0]                 taken_cnt_q;
  logic [WEIGHT_W-1:0]        weight_q;
  logic                       aborted;

  assign aborted = abort_i[tok_q.job.id];

  // cache tags, pins and replacement
  logic                       hit;
  logic [PROF_SLOTS-1:0]      hit_slots;
  logic [PROF_SLOTS-1:0][1:0] hit_order;
  logic [2:0]                 hit_count;
  logic [WEIGHT_W-1:0]        hit_weight;
  logic                       pin;
  logic                       victim_valid;
  logic [1:0]                 victim;
  logic                       take;
  logic                       compile_start;
  logic                       commit;
  logic                       release_pins;
  logic                       weight_match;

  // compile engines
  logic                       mask_start;
  logic                       mask_wr_en;
  logic [WORD_IDX_W-1:0]      mask_wr_word;
  logic [LANES-1:0]           mask_wr_data;
  node_flags_t                mask_wr_flags;
  logic                       mask_done;
  status_e                    mask_status;
  logic [WEIGHT_W-1:0]        mask_weight;

  logic                       walk_start;
  logic                       walk_stop;
  logic                       walk_rd_en;
  logic [WORD_IDX_W-1:0]      walk_rd_word;
  logic [LANES-1:0]           walk_rd_data;
  logic [N_MAX_LOG2-1:0]      walk_pos;
  logic [LEVELS:1][REC_W-1:0] tree_code;
  logic                       need_slot;
  logic                       rec_wr_en;
  logic [REC_ADDR_W-1:0]      rec_wr_word;
  logic [REC_WORD_W-1:0]      rec_wr_data;
  logic                       walk_done;
  logic [2:0]                 walk_slots_used;

  pcp_prof_cache u_cache (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .key_id_i        (tok_q.job.profile_id),
    .key_n_log2_i    (tok_q.job.n_log2),
    .hit_o           (hit),
    .hit_slots_o     (hit_slots),
    .hit_order_o     (hit_order),
    .hit_count_o     (hit_count),
    .hit_weight_o    (hit_weight),
    .pin_i           (pin),
    .pin_slots_i     (hit_slots),
    .victim_valid_o  (victim_valid),
    .victim_o        (victim),
    .take_i          (take),
    .compile_start_i (compile_start),
    .commit_i        (commit),
    .commit_slots_i  (taken_q),
    .commit_order_i  (order_q),
    .commit_count_i  (taken_cnt_q),
    .commit_weight_i (weight_q),
    .release_i       (release_pins),
    .release_slots_i (taken_q),
    .retire_i        (retire_i.valid),
    .retire_slots_i  (retire_i.slots),
    .flush_i         (flush_i)
  );

  pcp_prof_mask u_mask (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start_i         (mask_start),
    .addr_i          (tok_q.job.mask_addr),
    .n_log2_i        (tok_q.job.n_log2),
    .abort_i         (aborted),
    .rd_req_valid_o  (rd_req_valid_o),
    .rd_req_ready_i  (rd_req_ready_i),
    .rd_req_o        (rd_req_o),
    .rd_cancel_o     (rd_cancel_o),
    .rd_beat_valid_i (rd_beat_valid_i),
    .rd_beat_ready_o (rd_beat_ready_o),
    .rd_beat_i       (rd_beat_i),
    .word_valid_o    (mask_wr_en),
    .word_idx_o      (mask_wr_word),
    .word_o          (mask_wr_data),
    .word_flags_o    (mask_wr_flags),
    .done_o          (mask_done),
    .status_o        (mask_status),
    .weight_o        (mask_weight)
  );

  pcp_prof_tree u_tree (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .word_valid_i (mask_wr_en),
    .word_idx_i   (mask_wr_word),
    .word_flags_i (mask_wr_flags),
    .pos_i        (walk_pos),
    .code_o       (tree_code)
  );

  pcp_prof_walk u_walk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (walk_start),
    .stop_i        (walk_stop),
    .n_log2_i      (tok_q.job.n_log2),
    .mrd_en_o      (walk_rd_en),
    .mrd_word_o    (walk_rd_word),
    .mrd_data_i    (walk_rd_data),
    .pos_o         (walk_pos),
    .tree_code_i   (tree_code),
    .slots_taken_i (taken_cnt_q),
    .need_slot_o   (need_slot),
    .rec_wr_en_o   (rec_wr_en),
    .rec_wr_word_o (rec_wr_word),
    .rec_wr_data_o (rec_wr_data),
    .done_o        (walk_done),
    .slots_used_o  (walk_slots_used)
  );

  // job control
  logic lookup_ok;

  assign lookup_ok     = (state_q == P_LOOKUP) && (tok_q.status == ST_OK) && !aborted;
  assign weight_match  = (32'(hit_weight) == 32'(tok_q.job.k_len));
  assign pin           = lookup_ok && hit && weight_match;
  assign compile_start = (state_q == P_LOOKUP);
  assign take          = ((state_q == P_TAKE) && !aborted && victim_valid) ||
                         ((state_q == P_WALK) && !aborted && !walk_done && need_slot &&
                          victim_valid);
  assign mask_start    = (state_q == P_TAKE) && !aborted && victim_valid;
  assign walk_start    = (state_q == P_MASK) && mask_done && (mask_status == ST_OK);
  assign walk_stop     = (state_q == P_WALK) && aborted;
  assign commit        = (state_q == P_WALK) && !aborted && walk_done;
  assign release_pins  = ((state_q == P_MASK) && mask_done && (mask_status != ST_OK)) ||
                         walk_stop ||
                         (commit && (32'(weight_q) != 32'(tok_q.job.k_len)));

  assign job_ready_o = (state_q == P_IDLE);
  assign job_valid_o = (state_q == P_OUT);
  assign job_o       = tok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= P_IDLE;
      taken_q     <= '0;
      order_q     <= '0;
      taken_cnt_q <= '0;
      weight_q    <= '0;
    end else begin
      case (state_q)
        P_IDLE: begin
          if (job_valid_i) begin
            state_q     <= P_LOOKUP;
            taken_q     <= '0;
            order_q     <= '0;
            taken_cnt_q <= '0;
          end
        end
        P_LOOKUP: begin
          if (lookup_ok && !hit) begin
            state_q <= P_TAKE;
          end else begin
            state_q <= P_OUT;
          end
        end
        P_TAKE: begin
          if (aborted) begin
            state_q <= P_OUT;
          end else if (victim_valid) begin
            taken_q[victim] <= 1'b1;
            order_q[0]      <= victim;
            taken_cnt_q     <= 3'd1;
            state_q         <= P_MASK;
          end
        end
        P_MASK: begin
          if (mask_done) begin
            weight_q <= mask_weight;
            state_q  <= (mask_status == ST_OK) ? P_WALK : P_OUT;
          end
        end
        P_WALK: begin
          if (aborted || walk_done) begin
            state_q <= P_OUT;
          end else if (take) begin
            taken_q[victim]                  <= 1'b1;
            order_q[taken_cnt_q[1:0]]        <= victim;
            taken_cnt_q                      <= taken_cnt_q + 1'b1;
          end
        end
        P_OUT: begin
          if (job_ready_i) begin
            state_q <= P_IDLE;
          end
        end
        default: state_q <= P_IDLE;
      endcase
    end
  end

  // token: status and profile reference
  always_ff @(posedge clk_i) begin
    if (job_valid_i && job_ready_o) begin
      tok_q      <= job_i;
      tok_q.prof <= '0;
    end else begin
      case (state_q)
        P_LOOKUP: begin
          if (tok_q.status == ST_OK && aborted) begin
            tok_q.status <= ST_ABORTED;
          end else if (lookup_ok && hit) begin
            if (weight_match) begin
              tok_q.prof.pinned <= hit_slots;
              tok_q.prof.order  <= hit_order;
              tok_q.prof.count  <= hit_count;
            end else begin
              tok_q.status <= ST_INVALID;
            end
          end
        end
        P_TAKE: begin
          if (aborted) begin
            tok_q.status <= ST_ABORTED;
          end
        end
        P_MASK: begin
          if (mask_done && mask_status != ST_OK) begin
            tok_q.status <= mask_status;
          end
        end
        P_WALK: begin
          if (aborted) begin
            tok_q.status <= ST_ABORTED;
          end else if (walk_done) begin
            if (32'(weight_q) == 32'(tok_q.job.k_len)) begin
              tok_q.prof.pinned <= taken_q;
              tok_q.prof.order  <= order_q;
              tok_q.prof.count  <= taken_cnt_q;
            end else begin
              tok_q.status <= ST_INVALID;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // slot memories
  logic [PROF_SLOTS-1:0][REC_WORD_W-1:0] rec_data;
  logic [PROF_SLOTS-1:0][LANES-1:0]      mask_data;
  logic [1:0]                            rec_wr_slot;
  logic [1:0]                            rec_rd_slot;
  logic [1:0]                            sel_slot;
  logic [1:0]                            mask_slot;
  logic [RAM_RD_LAT-1:0][1:0]            rec_slot_pipe_q;
  logic [RAM_RD_LAT-1:0][1:0]            sel_slot_pipe_q;

  assign rec_wr_slot = order_q[rec_wr_word[REC_ADDR_W-1:SLOT_WORD_W]];
  assign rec_rd_slot = rec_rd_addr_i[REC_ADDR_W-1:SLOT_WORD_W];
  assign sel_slot    = mask_rd_addr_i[MASK_ADDR_W-1:WORD_IDX_W];
  assign mask_slot   = order_q[0];

  for (genvar s = 0; s < PROF_SLOTS; s++) begin : g_slot
    logic                  mask_rd_en;
    logic [WORD_IDX_W-1:0] mask_rd_word;
    logic                  walk_here;

    assign walk_here    = walk_rd_en && (mask_slot == 2'(s));
    assign mask_rd_en   = walk_here || (mask_rd_en_i && sel_slot == 2'(s));
    assign mask_rd_word = walk_here ? walk_rd_word : mask_rd_addr_i[WORD_IDX_W-1:0];

    pcp_ram_1r1w #(
      .DEPTH   (SLOT_REC_WORDS),
      .WIDTH   (REC_WORD_W),
      .OUT_REG (1'b1)
    ) u_rec_ram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (rec_wr_en && rec_wr_slot == 2'(s)),
      .wr_addr_i (rec_wr_word[SLOT_WORD_W-1:0]),
      .wr_data_i (rec_wr_data),
      .rd_en_i   (rec_rd_en_i && rec_rd_slot == 2'(s)),
      .rd_addr_i (rec_rd_addr_i[SLOT_WORD_W-1:0]),
      .rd_data_o (rec_data[s])
    );

    pcp_ram_1r1w #(
      .DEPTH   (MASK_WORDS),
      .WIDTH   (LANES),
      .OUT_REG (1'b1)
    ) u_mask_ram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (mask_wr_en && mask_slot == 2'(s)),
      .wr_addr_i (mask_wr_word),
      .wr_data_i (mask_wr_data),
      .rd_en_i   (mask_rd_en),
      .rd_addr_i (mask_rd_word),
      .rd_data_o (mask_data[s])
    );

    `PCP_ASSERT(mask_port_conflict_a, !(walk_here && mask_rd_en_i && sel_slot == 2'(s)), clk_i,
                rst_ni)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_slot_pipe_q <= '0;
      sel_slot_pipe_q <= '0;
    end else begin
      rec_slot_pipe_q <= {rec_slot_pipe_q[RAM_RD_LAT-2:0], rec_rd_slot};
      sel_slot_pipe_q <= {sel_slot_pipe_q[RAM_RD_LAT-2:0], sel_slot};
    end
  end

  assign rec_rd_data_o  = rec_data[rec_slot_pipe_q[RAM_RD_LAT-1]];
  assign mask_rd_data_o = mask_data[sel_slot_pipe_q[RAM_RD_LAT-1]];
  assign walk_rd_data   = mask_data[mask_slot];

  // the channel buffer half of retire belongs to the front end
  logic unused_retire;
  assign unused_retire = ^{retire_i.buf_valid, retire_i.buf_id};

  // checks
  `PCP_ASSERT_HANDSHAKE(job_in_hs_a, job_valid_i, job_ready_o, job_i, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(job_out_hs_a, job_valid_o, job_ready_i, job_o, clk_i, rst_ni)
  `PCP_ASSERT(rec_write_owned_a, !rec_wr_en || taken_q[rec_wr_slot], clk_i, rst_ni)
  `PCP_ASSERT(mask_write_owned_a, !mask_wr_en || taken_q[mask_slot], clk_i, rst_ni)
  `PCP_ASSERT(slots_match_a, !commit || walk_slots_used == taken_cnt_q, clk_i, rst_ni)
  `PCP_ASSERT(take_limit_a, !take || taken_cnt_q < 3'(PROF_SLOTS), clk_i, rst_ni)
  `PCP_ASSERT(failed_unpinned_a, !job_valid_o || job_o.status == ST_OK || job_o.prof.pinned == '0,
              clk_i, rst_ni)
  `PCP_ASSERT(
    ok_pinned_a,
    !job_valid_o || job_o.status != ST_OK || (job_o.prof.pinned != '0 && job_o.prof.count != '0),
    clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(job_valid_known_a, job_valid_i, clk_i, rst_ni)
  `PCP_ASSERT_KNOWN(flush_known_a, flush_i, clk_i, rst_ni)

endmodule
