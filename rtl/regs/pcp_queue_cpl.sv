`include "pcp_assert.svh"

module pcp_queue_cpl
  import pcp_pkg::*;
#(
  parameter int unsigned RECORDS = 4,
  parameter int unsigned OPEN_MAX = 4
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  queue_cfg_t   cfg_i,

  // finished jobs
  input  logic         dec_done_valid_i,
  output logic         dec_done_ready_o,
  input  dec_token_t   dec_done_i,
  input  logic [1:0]   comb_pending_i,
  input  logic [1:0]   comb_written_i,
  input  status_e [1:0] comb_status_i,
  input  logic         enc_done_valid_i,
  output logic         enc_done_ready_o,
  input  enc_done_t    enc_done_i,

  // job tables
  output logic         dec_close_o,
  output logic         enc_close_o,
  output logic         dec_free_o,
  output logic         enc_free_o,
  output ring_idx_t    free_index_o,
  output retire_t      retire_o,

  output ring_idx_t    cpl_prod_o,
  output logic         cpl_halt_o,
  output logic         cpl_written_o,
  output logic         cpl_error_o,
  output logic         ring_full_o,
  output logic         busy_o,

  // dma write client
  output logic         wr_req_valid_o,
  input  logic         wr_req_ready_i,
  output dma_req_t     wr_req_o,
  output logic         wr_beat_valid_o,
  input  logic         wr_beat_ready_i,
  output dma_wr_beat_t wr_beat_o,
  input  logic         wr_done_valid_i,
  output logic         wr_done_ready_o,
  input  status_e      wr_done_status_i
);

  localparam int unsigned CPL_ALIGN_LOG2 = $clog2(CPL_BYTES);
  localparam int unsigned PTR_W = $clog2(RECORDS);
  localparam int unsigned POS_W = PTR_W + 1;
  localparam int unsigned OPEN_W = $clog2(OPEN_MAX + 1);
  localparam int unsigned SLOT_W = RING_SLOT_W;

  // record positions carry one bit above the entry index, so that full and empty differ
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [PTR_W-1:0] entry_t;

  typedef enum logic [1:0] {
    SEND_IDLE,
    SEND_REQ,
    SEND_BEAT0,
    SEND_BEAT1
  } send_state_e;

  typedef struct packed {
    logic                  encode;
    logic [PROF_SLOTS-1:0] slots;
    logic                  buf_valid;
    logic                  buf_id;
  } entry_info_t;

  // records from the done token until their own response returned OKAY
  cpl_t        record_q [RECORDS];
  entry_info_t info_q   [RECORDS];
  pos_t        head_q;
  pos_t        issue_q;
  pos_t        tail_q;
  logic [OPEN_W-1:0] drop_q;

  send_state_e state_q;
  entry_t      send_q;
  dma_req_t    req_q;
  ring_idx_t   prod_q;
  ring_idx_t   take_index_q;
  ring_idx_t   send_index_q;
  logic        raise_q;
  logic        halt_q;
  retire_t     retire_q;

  logic        dec_wait_q;
  logic        enc_wait_q;
  logic        enc_first_q;
  logic        enc_older;
  logic        dec_valid;
  logic        comb_wait;
  logic        comb_failed;
  logic        comb_written;
  status_e     dec_status;
  logic        take;
  logic        take_dec;
  logic        take_enc;
  cpl_t        dec_record;
  cpl_t        enc_record;
  entry_info_t dec_info;
  entry_info_t enc_info;

  pos_t        held;
  pos_t        in_flight;
  logic [OPEN_W:0] outstanding;
  ring_idx_t   ring_mask;
  logic [RING_IDX_W:0] ring_size;
  ring_idx_t   take_fill;
  ring_idx_t   fill;
  ring_idx_t   send_fill;
  logic        can_take;
  logic        can_send;
  logic        raise;
  logic        req_hs;
  logic        beat_hs;
  logic        resp_hs;
  logic        resp_drop;
  logic        resp_ok;
  logic        resp_error;
  entry_t      head_entry;
  logic        unused_cfg;

  assign unused_cfg = ^{cfg_i.dec_en, cfg_i.enc_en, cfg_i.stop, cfg_i.pack_en, cfg_i.dec_ring,
                        cfg_i.enc_ring, cfg_i.dec_prod, cfg_i.enc_prod};

  // a decode job is done once its combining write-back has reported its last response
  assign comb_wait   = dec_done_i.buf_valid && comb_pending_i[dec_done_i.buf_id];
  assign comb_failed = dec_done_i.buf_valid && (comb_status_i[dec_done_i.buf_id] != ST_OK);
  assign comb_written = dec_done_i.buf_valid && comb_written_i[dec_done_i.buf_id];
  assign dec_valid   = dec_done_valid_i && !comb_wait;
  assign dec_status  = (comb_failed && dec_done_i.status == ST_OK) ?
                       comb_status_i[dec_done_i.buf_id] : dec_done_i.status;

  // ring space, counted over every record held so far
  assign held       = tail_q - head_q;
  assign in_flight  = issue_q - head_q;
  assign outstanding = (OPEN_W + 1)'(in_flight) + (OPEN_W + 1)'(drop_q);
  assign ring_size  = (RING_IDX_W + 1)'(1) << cfg_i.cpl_ring.size_log2;
  assign ring_mask  = ring_idx_t'(ring_size - 1'b1);
  assign take_fill  = take_index_q - cfg_i.cpl_cons;
  assign send_fill  = send_index_q - cfg_i.cpl_cons;

  // a token is taken only when its record has a place in the ring, so a full ring stalls the
  // engine
  assign can_take = rst_ni && (held < pos_t'(RECORDS)) && cfg_i.cpl_en && !halt_q &&
                    !resp_error && ((RING_IDX_W + 1)'(take_fill) < ring_size);

  // a done token that has waited longer goes first, decode on a tie
  assign enc_older = enc_wait_q && (!dec_wait_q || enc_first_q);
  assign take_dec  = can_take && dec_valid && !(enc_done_valid_i && enc_older);
  assign take_enc  = can_take && enc_done_valid_i && !take_dec;
  assign take      = take_dec || take_enc;

  assign dec_done_ready_o = take_dec;
  assign enc_done_ready_o = take_enc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_wait_q  <= 1'b0;
      enc_wait_q  <= 1'b0;
      enc_first_q <= 1'b0;
    end else begin
      dec_wait_q <= dec_valid && !take_dec;
      enc_wait_q <= enc_done_valid_i && !take_enc;
      if (enc_wait_q && !dec_wait_q && dec_valid) begin
        enc_first_q <= 1'b1;
      end else if (!enc_wait_q) begin
        enc_first_q <= 1'b0;
      end
    end
  end

  // records
  always_comb begin
    dec_record               = '0;
    dec_record.tag           = dec_done_i.job.tag;
    dec_record.status        = dec_status;
    dec_record.job_type      = JOB_DECODE;
    dec_record.crc_ok        = dec_done_i.crc_ok && (dec_status == ST_OK) &&
                               (dec_done_i.job.crc_len != '0);
    dec_record.comb_undefined = dec_done_i.comb_undefined || comb_failed;
    dec_record.comb_written  = comb_written && !dec_record.comb_undefined;
    dec_record.list_used     = 8'(dec_done_i.list_used);
    dec_record.attempts      = 8'(dec_done_i.attempts);
    dec_record.chase         = dec_done_i.chase;
    if (dec_status != ST_OK) begin
      dec_record.chase.passed  = 1'b0;
      dec_record.chase.pattern = '0;
    end
    dec_record.ring_index    = dec_done_i.job.ring_index;
    dec_record.cycles        = dec_done_i.decode_cycles;
    dec_record.select_cycles = dec_done_i.select_cycles;

    dec_record.crc_pass      = (dec_status == ST_OK) ? dec_done_i.crc_pass : '0;

    dec_info           = '0;
    dec_info.slots     = dec_done_i.prof.pinned;
    dec_info.buf_valid = dec_done_i.buf_valid;
    dec_info.buf_id    = dec_done_i.buf_id;

    enc_record               = '0;
    enc_record.tag           = enc_done_i.job.tag;
    enc_record.status        = enc_done_i.status;
    enc_record.job_type      = JOB_ENCODE;
    enc_record.ring_index    = enc_done_i.job.ring_index;
    enc_record.cycles        = enc_done_i.cycles;
  end

  assign enc_info = '{encode: 1'b1, default: '0};

  always_ff @(posedge clk_i) begin
    if (take) begin
      record_q[entry_t'(tail_q)] <= take_dec ? dec_record : enc_record;
      info_q[entry_t'(tail_q)]   <= take_dec ? dec_info : enc_info;
    end
  end

  // sending: a request, then its two beats, and the next request after the last beat
  assign can_send = (issue_q != tail_q) && (outstanding < (OPEN_W + 1)'(OPEN_MAX)) &&
                    cfg_i.cpl_en && !halt_q && !resp_error &&
                    ((RING_IDX_W + 1)'(send_fill) < ring_size);

  assign req_hs  = wr_req_valid_o && wr_req_ready_i;
  assign beat_hs = wr_beat_valid_o && wr_beat_ready_i;
  assign raise   = can_send && ((state_q == SEND_IDLE) || ((state_q == SEND_BEAT1) && beat_hs));

  // the request is loaded in every cycle in which it is not offered, so that the DMA's beat
  // ready, which arrives late, only reaches the few registers that raise updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEND_IDLE;
      send_q  <= '0;
      req_q   <= '0;
    end else begin
      unique case (state_q)
        SEND_IDLE:  if (raise) state_q <= SEND_REQ;
        SEND_REQ:   if (req_hs) state_q <= SEND_BEAT0;
        SEND_BEAT0: if (beat_hs) state_q <= SEND_BEAT1;
        SEND_BEAT1: if (beat_hs) state_q <= raise ? SEND_REQ : SEND_IDLE;
        default:    state_q <= SEND_IDLE;
      endcase

      if (raise) begin
        send_q <= entry_t'(issue_q);
      end
      if (state_q != SEND_REQ) begin
        req_q.addr <= ring_entry_addr(
            cfg_i.cpl_ring.base, RING_LOW_W'(SLOT_W'(send_index_q & ring_mask)) << CPL_ALIGN_LOG2);
        req_q.len  <= 32'(CPL_BYTES);
        req_q.sg   <= 1'b0;
      end
    end
  end

  assign wr_req_valid_o  = (state_q == SEND_REQ);
  assign wr_req_o        = req_q;
  assign wr_beat_valid_o = (state_q == SEND_BEAT0) || (state_q == SEND_BEAT1);
  assign wr_beat_o.data  = (state_q == SEND_BEAT1) ? record_q[send_q][2*AXI_DATA_W-1:AXI_DATA_W]
                                                   : record_q[send_q][AXI_DATA_W-1:0];
  assign wr_beat_o.last  = (state_q == SEND_BEAT1);

  // responses in request order; after a failed one, those already raised behind it are
  // taken without effect, and every record from the failed one on is written again
  assign head_entry      = entry_t'(head_q);
  assign wr_done_ready_o = (outstanding != '0);
  assign resp_hs         = wr_done_valid_i && wr_done_ready_o;
  assign resp_drop       = resp_hs && (drop_q != '0);
  assign resp_ok         = resp_hs && (drop_q == '0) && (wr_done_status_i == ST_OK);
  assign resp_error      = resp_hs && (drop_q == '0) && (wr_done_status_i != ST_OK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      issue_q      <= '0;
      tail_q       <= '0;
      drop_q       <= '0;
      prod_q       <= '0;
      take_index_q <= '0;
      send_index_q <= '0;
      raise_q      <= 1'b0;
      halt_q       <= 1'b0;
      retire_q     <= '0;
    end else begin
      halt_q         <= cfg_i.cpl_en && (halt_q || resp_error);
      raise_q        <= raise;
      retire_q.valid <= 1'b0;

      if (take) begin
        tail_q       <= tail_q + 1'b1;
        take_index_q <= take_index_q + 1'b1;
      end

      // the ring index to send follows a raise one cycle late, as no raise can follow in that
      // cycle; a failed response rewinds it over that pending step
      if (resp_error) begin
        issue_q      <= head_q;
        send_index_q <= prod_q;
        drop_q       <= OPEN_W'(in_flight - 1'b1);
      end else begin
        if (raise) begin
          issue_q <= issue_q + 1'b1;
        end
        if (raise_q) begin
          send_index_q <= send_index_q + 1'b1;
        end
      end

      if (resp_drop) begin
        drop_q <= drop_q - 1'b1;
      end

      if (resp_ok) begin
        head_q <= head_q + 1'b1;
        prod_q <= prod_q + 1'b1;
        if (!info_q[head_entry].encode) begin
          retire_q.valid     <= 1'b1;
          retire_q.slots     <= info_q[head_entry].slots;
          retire_q.buf_valid <= info_q[head_entry].buf_valid;
          retire_q.buf_id    <= info_q[head_entry].buf_id;
        end
      end
    end
  end

  assign dec_close_o   = take_dec;
  assign enc_close_o   = take_enc;
  assign dec_free_o    = resp_ok && !info_q[head_entry].encode;
  assign enc_free_o    = resp_ok && info_q[head_entry].encode;
  assign free_index_o  = record_q[head_entry].ring_index;
  assign retire_o      = retire_q;
  assign cpl_prod_o    = prod_q;
  assign cpl_halt_o    = halt_q;
  assign cpl_written_o = resp_ok;
  assign cpl_error_o   = resp_error;
  assign busy_o        = (held != '0) || (drop_q != '0) || retire_q.valid;

  // ring full with this cycle's record counted, against CPL_CONS before any write in the cycle
  assign fill        = prod_q - cfg_i.cpl_cons;
  assign ring_full_o = resp_ok ? (fill == ring_mask) : ((RING_IDX_W + 1)'(fill) == ring_size);

  // assertions
  `PCP_ASSERT_HANDSHAKE(wr_req_a, wr_req_valid_o, wr_req_ready_i, wr_req_o, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(wr_beat_a, wr_beat_valid_o, wr_beat_ready_i, wr_beat_o, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(dec_done_a, dec_done_valid_i, dec_done_ready_o, dec_done_i, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(enc_done_a, enc_done_valid_i, enc_done_ready_o, enc_done_i, clk_i, rst_ni)
  `PCP_ASSERT_HANDSHAKE(wr_done_a, wr_done_valid_i, wr_done_ready_o, wr_done_status_i, clk_i,
                        rst_ni)
  `PCP_ASSERT(one_take_a, !(take_dec && take_enc), clk_i, rst_ni)
  `PCP_ASSERT(decode_first_a,
              dec_valid && enc_done_valid_i && !dec_wait_q && !enc_wait_q && can_take |-> take_dec,
              clk_i, rst_ni)
  `PCP_ASSERT(held_range_a, (held <= pos_t'(RECORDS)) && (in_flight <= held), clk_i, rst_ni)
  `PCP_ASSERT(open_range_a, outstanding <= (OPEN_W + 1)'(OPEN_MAX), clk_i, rst_ni)
  `PCP_ASSERT(no_overrun_a, raise |-> (RING_IDX_W + 1)'(send_fill) < ring_size, clk_i, rst_ni)
  `PCP_ASSERT(send_held_a,
              (state_q != SEND_IDLE) |-> pos_t'(entry_t'(send_q - entry_t'(head_q))) < held, clk_i,
              rst_ni)
  `PCP_ASSERT(send_enabled_a, raise |-> cfg_i.cpl_en && !halt_q, clk_i, rst_ni)
  `PCP_ASSERT(response_expected_a,
              wr_done_valid_i |-> outstanding > (OPEN_W + 1)'(state_q == SEND_REQ), clk_i, rst_ni)
  `PCP_ASSERT(raised_in_order_a, raise |-> (issue_q != tail_q) && (in_flight < held), clk_i, rst_ni)
  `PCP_ASSERT(response_after_request_a,
              resp_ok |-> (in_flight != '0) && !((state_q == SEND_REQ) && (send_q == head_entry)),
              clk_i, rst_ni)
  `PCP_ASSERT(error_in_flight_a, resp_error |-> in_flight != '0, clk_i, rst_ni)
  `PCP_ASSERT(
    record_reserved_a,
    resp_ok |-> record_q[head_entry].reserved_18 == '0 && record_q[head_entry].reserved_flags == '0,
    clk_i, rst_ni)
  `PCP_ASSERT(
    crc_pass_packed_only_a,
    resp_ok && ((record_q[head_entry].status != ST_OK) || (record_q[head_entry].job_type == JOB_ENCODE) || !PACK_DEC_EN) |-> record_q[head_entry].crc_pass == '0,
    clk_i, rst_ni)
  `PCP_ASSERT(retire_decode_only_a, retire_q.valid |-> $past(dec_free_o), clk_i, rst_ni)
  `PCP_ASSERT(full_no_record_a, ring_full_o |-> !take && !raise, clk_i, rst_ni)
  `PCP_ASSERT(halt_enabled_a, $rose(halt_q) |-> $past(resp_error) && $past(cfg_i.cpl_en), clk_i,
              rst_ni)
  `PCP_ASSERT(take_index_a, take_index_q == prod_q + ring_idx_t'(held), clk_i, rst_ni)
  `PCP_ASSERT(send_index_a, send_index_q + ring_idx_t'(raise_q) == prod_q + ring_idx_t'(in_flight),
              clk_i, rst_ni)
  `PCP_ASSERT(raise_once_a, raise_q |-> (state_q == SEND_REQ) && !raise, clk_i, rst_ni)
  `PCP_ASSERT(rewrite_at_failed_a, resp_error |=> (issue_q == head_q) && (prod_q == $past(prod_q)),
              clk_i, rst_ni)
  `PCP_ASSERT(list_used_size_a, dec_done_valid_i |-> $onehot0(dec_done_i.list_used)
                                && (dec_done_i.list_used <= LIST_W'(L_MAX)), clk_i, rst_ni)
  `PCP_COVER(list_used_max_c, take_dec && (dec_done_i.list_used == LIST_W'(L_MAX)), clk_i, rst_ni)

endmodule
