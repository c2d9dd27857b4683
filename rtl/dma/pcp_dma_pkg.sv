package pcp_dma_pkg;

  import pcp_pkg::*;

  localparam int unsigned BEAT_OFF_W = $clog2(BEAT_BYTES);
  localparam int unsigned BURST_BEATS = MAX_BURST_BYTES / BEAT_BYTES;
  localparam int unsigned BURST_LEN_W = $clog2(BURST_BEATS);
  localparam int unsigned XFER_LEN_W = 32;
  localparam int unsigned SG_OWNERS = RD_CLIENTS + WR_CLIENTS;
  localparam int unsigned SG_OWNER_W = $clog2(SG_OWNERS);
  localparam int unsigned RD_CNT_W = $clog2(RD_OUTSTANDING + 1);
  localparam int unsigned WR_CLIENT_W = $clog2(WR_CLIENTS);

  // buffer depths in beats, powers of two of at least one full burst. The larger buffers map to
  // register-file macros of 128 words, so 128 costs no more than 64.
  localparam int unsigned RD_BUF_DEPTH_SMALL = 16;
  localparam int unsigned RD_BUF_DEPTH = 128;
  localparam int unsigned WR_BUF_DEPTH_SMALL = 16;
  localparam int unsigned WR_BUF_DEPTH = 128;

  // bursts generated ahead of the write buffer, per client
  localparam int unsigned WR_BURST_QUEUE = 8;

  // bursts granted and not yet fully read by a read client
  localparam int unsigned RD_BURST_QUEUE = 16;

  // write transfers open per client
  localparam int unsigned WR_OPEN_MAX = 4;

  typedef logic [BEAT_OFF_W-1:0] beat_off_t;
  typedef logic [BURST_LEN_W-1:0] burst_len_t;
  typedef logic [XFER_LEN_W-1:0] xfer_len_t;

  // contiguous piece of a buffer
  typedef struct packed {
    addr_t     addr;
    xfer_len_t len;
    logic      last;
  } piece_t;

  // beats of a burst and the bytes used in its first and last beat
  typedef struct packed {
    burst_len_t len;
    beat_off_t  first_off;
    beat_off_t  last_off;
    logic       last;
  } burst_shape_t;

  typedef struct packed {
    addr_t        addr;
    burst_shape_t shape;
  } burst_t;

  // realigned write beat in a client's write buffer
  typedef struct packed {
    beat_t                 data;
    logic [AXI_STRB_W-1:0] strb;
  } wr_entry_t;

  // write burst waiting for its address phase
  typedef struct packed {
    addr_t      addr;
    burst_len_t len;
  } wr_addr_t;

  // address phase waiting for the port
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    addr_t               addr;
    burst_len_t          len;
  } axi_addr_t;

  // write burst in address order, for the data channel
  typedef struct packed {
    logic [WR_CLIENT_W-1:0] client;
    burst_len_t             len;
    logic                   drop;
  } wr_order_t;

endpackage
