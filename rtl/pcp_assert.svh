`ifndef PCP_ASSERT_SVH
`define PCP_ASSERT_SVH

// assertions are compiled out for synthesis
`ifndef SYNTHESIS
`define PCP_ASSERTIONS_ON
`endif

`ifdef PCP_ASSERTIONS_ON

`define PCP_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s failed", `"name`");

// valid held until ready, payload stable while waiting
`define PCP_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  name``_hold : assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> (valid)) \
    else $error("%m: %s dropped valid", `"name`"); \
  name``_stable : assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> $stable(payload)) \
    else $error("%m: %s changed payload", `"name`");

`define PCP_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s unknown", `"name`");

`define PCP_ASSERT_ONEHOT0(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) $onehot0(sig)) \
    else $error("%m: %s not one-hot", `"name`");

`define PCP_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define PCP_ASSERT(name, prop, clk, rst_n)
`define PCP_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define PCP_ASSERT_KNOWN(name, sig, clk, rst_n)
`define PCP_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define PCP_COVER(name, prop, clk, rst_n)

`endif

`endif
