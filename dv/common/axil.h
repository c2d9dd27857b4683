#ifndef PCP_AXIL_H
#define PCP_AXIL_H

#include <cstdint>
#include <random>

#include "pcp_regs.h"
#include "tb.h"

namespace pcp {

// AXI4-Lite master on the s_axil_* ports; one write and one read may be in flight
template <class Top>
class Axil {
 public:
  Axil(Tb<Top>& tb, uint64_t seed) : tb_(tb), top_(tb.top()), rng_(seed ^ 0x5A5AC0DEULL) {
    idle_outputs();
    tb.on_before_edge([this] { before_edge(); });
    tb.on_after_edge([this] { after_edge(); });
  }

  // random delays before each valid and ready; off for cycle-exact tests
  bool random_delays = true;
  unsigned max_delay = 3;

  // blocking access
  uint32_t read(uint32_t addr, uint64_t limit = 1000) {
    start_read(addr);
    tb_.wait_until([this] { return read_done(); }, limit, "AXI4-Lite read");
    return rd_data_;
  }

  void write(uint32_t addr, uint32_t data, unsigned strb = 0xF, uint64_t limit = 1000) {
    start_write(addr, data, strb);
    tb_.wait_until([this] { return write_done(); }, limit, "AXI4-Lite write");
  }

  // non-blocking access for tests that race a register write against the block
  void start_read(uint32_t addr) {
    if (rd_busy_) fatal("AXI4-Lite read started while one is in flight");
    rd_busy_ = true;
    rd_addr_ = addr;
    ar_wait_ = delay();
    r_wait_ = delay();
    ar_done_ = false;
    rd_data_ = 0;
  }

  void start_write(uint32_t addr, uint32_t data, unsigned strb = 0xF) {
    if (wr_busy_) fatal("AXI4-Lite write started while one is in flight");
    wr_busy_ = true;
    wr_addr_ = addr;
    wr_data_ = data;
    wr_strb_ = strb & 0xF;
    aw_wait_ = delay();
    w_wait_ = delay();
    b_wait_ = delay();
    aw_done_ = false;
    w_done_ = false;
    b_seen_ = false;
  }

  bool read_done() const { return !rd_busy_; }
  bool write_done() const { return !wr_busy_; }
  uint32_t read_data() const { return rd_data_; }

  // cycle at which the last address and data handshakes took place
  uint64_t ar_cycle() const { return ar_cycle_; }
  uint64_t aw_cycle() const { return aw_cycle_; }
  uint64_t w_cycle() const { return w_cycle_; }

 private:
  Tb<Top>& tb_;
  Top* top_;
  std::mt19937_64 rng_;

  bool rd_busy_ = false, ar_done_ = false;
  uint32_t rd_addr_ = 0, rd_data_ = 0;
  unsigned ar_wait_ = 0, r_wait_ = 0;

  bool wr_busy_ = false, aw_done_ = false, w_done_ = false, b_seen_ = false;
  uint32_t wr_addr_ = 0, wr_data_ = 0;
  unsigned wr_strb_ = 0, aw_wait_ = 0, w_wait_ = 0, b_wait_ = 0;

  bool ar_fire_ = false, r_fire_ = false, aw_fire_ = false, w_fire_ = false, b_fire_ = false;
  bool r_prev_wait_ = false, b_prev_wait_ = false;
  uint32_t r_prev_data_ = 0;
  unsigned r_prev_resp_ = 0, b_prev_resp_ = 0;
  uint64_t ar_cycle_ = 0, aw_cycle_ = 0, w_cycle_ = 0;

  unsigned delay() { return random_delays ? unsigned(rng_() % (max_delay + 1)) : 0; }

  void idle_outputs() {
    top_->s_axil_awvalid_i = 0;
    top_->s_axil_awaddr_i = 0;
    top_->s_axil_awprot_i = 0;
    top_->s_axil_wvalid_i = 0;
    top_->s_axil_wdata_i = 0;
    top_->s_axil_wstrb_i = 0;
    top_->s_axil_bready_i = 0;
    top_->s_axil_arvalid_i = 0;
    top_->s_axil_araddr_i = 0;
    top_->s_axil_arprot_i = 0;
    top_->s_axil_rready_i = 0;
  }

  void before_edge() {
    ar_fire_ = top_->s_axil_arvalid_i && top_->s_axil_arready_o;
    r_fire_ = top_->s_axil_rvalid_o && top_->s_axil_rready_i;
    aw_fire_ = top_->s_axil_awvalid_i && top_->s_axil_awready_o;
    w_fire_ = top_->s_axil_wvalid_i && top_->s_axil_wready_o;
    b_fire_ = top_->s_axil_bvalid_o && top_->s_axil_bready_i;

    if (!tb_.rst_ni()) {
      r_prev_wait_ = b_prev_wait_ = false;
      return;
    }

    // slave holds its responses until taken
    if (r_prev_wait_) {
      if (!top_->s_axil_rvalid_o)
        fail("AXI4-Lite rvalid dropped before rready");
      else if (top_->s_axil_rdata_o != r_prev_data_ || top_->s_axil_rresp_o != r_prev_resp_)
        fail("AXI4-Lite rdata changed while waiting for rready");
    }
    if (b_prev_wait_) {
      if (!top_->s_axil_bvalid_o)
        fail("AXI4-Lite bvalid dropped before bready");
      else if (top_->s_axil_bresp_o != b_prev_resp_)
        fail("AXI4-Lite bresp changed while waiting for bready");
    }
    r_prev_wait_ = top_->s_axil_rvalid_o && !top_->s_axil_rready_i;
    r_prev_data_ = top_->s_axil_rdata_o;
    r_prev_resp_ = top_->s_axil_rresp_o;
    b_prev_wait_ = top_->s_axil_bvalid_o && !top_->s_axil_bready_i;
    b_prev_resp_ = top_->s_axil_bresp_o;

    if (top_->s_axil_rvalid_o && !(rd_busy_ && ar_done_)) fail("AXI4-Lite rvalid without a read");
    if (top_->s_axil_bvalid_o && !(wr_busy_ && aw_done_ && w_done_))
      fail("AXI4-Lite bvalid before the write address and data were taken");
    if (r_fire_ && top_->s_axil_rresp_o != 0)
      fail("AXI4-Lite read of 0x%03x answered with response %u", rd_addr_, unsigned(top_->s_axil_rresp_o));
    if (b_fire_ && top_->s_axil_bresp_o != 0)
      fail("AXI4-Lite write of 0x%03x answered with response %u", wr_addr_, unsigned(top_->s_axil_bresp_o));
    if (r_fire_) rd_data_ = top_->s_axil_rdata_o;
  }

  void after_edge() {
    if (!tb_.rst_ni()) {
      // an access in flight is dropped with the reset of the port
      rd_busy_ = wr_busy_ = false;
      idle_outputs();
      return;
    }

    uint64_t now = tb_.cycle();
    if (ar_fire_) {
      ar_done_ = true;
      ar_cycle_ = now;
    }
    if (r_fire_) rd_busy_ = false;
    if (aw_fire_) {
      aw_done_ = true;
      aw_cycle_ = now;
    }
    if (w_fire_) {
      w_done_ = true;
      w_cycle_ = now;
    }
    if (b_fire_) wr_busy_ = false;

    // read
    bool arvalid = false;
    if (rd_busy_ && !ar_done_) {
      if (ar_wait_)
        ar_wait_--;
      else
        arvalid = true;
    }
    top_->s_axil_arvalid_i = arvalid;
    top_->s_axil_araddr_i = arvalid ? rd_addr_ : 0;
    top_->s_axil_arprot_i = arvalid ? unsigned(rng_() % 8) : 0;
    bool rready = false;
    if (rd_busy_ && ar_done_) {
      if (r_wait_)
        r_wait_--;
      else
        rready = true;
    }
    top_->s_axil_rready_i = rready || (random_delays && !rd_busy_ && rng_() % 4 == 0);

    // write
    bool awvalid = false, wvalid = false;
    if (wr_busy_ && !aw_done_) {
      if (aw_wait_)
        aw_wait_--;
      else
        awvalid = true;
    }
    if (wr_busy_ && !w_done_) {
      if (w_wait_)
        w_wait_--;
      else
        wvalid = true;
    }
    top_->s_axil_awvalid_i = awvalid;
    top_->s_axil_awaddr_i = awvalid ? wr_addr_ : 0;
    top_->s_axil_awprot_i = awvalid ? unsigned(rng_() % 8) : 0;
    top_->s_axil_wvalid_i = wvalid;
    top_->s_axil_wdata_i = wvalid ? wr_data_ : 0;
    top_->s_axil_wstrb_i = wvalid ? wr_strb_ : 0;
    bool bready = false;
    if (wr_busy_ && aw_done_ && w_done_) {
      if (b_wait_)
        b_wait_--;
      else
        bready = true;
    }
    top_->s_axil_bready_i = bready || (random_delays && !wr_busy_ && rng_() % 4 == 0);
  }
};

}  // namespace pcp

#endif
