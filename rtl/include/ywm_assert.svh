// Assertion macros shared by every module of the engine.
`ifndef YWM_ASSERT_SVH
`define YWM_ASSERT_SVH

`ifndef YWM_NO_ASSERT
`ifndef SYNTHESIS
`define YWM_ASSERTS_ON
`endif
`endif

// Property that holds on every clock while out of reset.
`ifdef YWM_ASSERTS_ON
`define YWM_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assertion %s failed", `"name`");
`else
`define YWM_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

// Valid held with stable payload until ready.
`ifdef YWM_ASSERTS_ON
`define YWM_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name``_hold: assert property (@(posedge clk) disable iff (!rst_n) \
    ((valid) && !(ready)) |=> (valid)) \
    else $error("%m: %s dropped valid before ready", `"name`"); \
  name``_stable: assert property (@(posedge clk) disable iff (!rst_n) \
    ((valid) && !(ready)) |=> $stable(payload)) \
    else $error("%m: %s changed payload before ready", `"name`");
`else
`define YWM_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`endif

// Signal never unknown while out of reset.
`ifdef YWM_ASSERTS_ON
`define YWM_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");
`else
`define YWM_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

// At most one bit set.
`ifdef YWM_ASSERTS_ON
`define YWM_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sig)) \
    else $error("%m: %s has more than one bit set", `"name`");
`else
`define YWM_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

// Elaboration-time check of parameters.
`define YWM_STATIC_ASSERT(name, cond) \
  if (!(cond)) begin : name \
    $error("static assertion %s failed", `"name`"); \
  end

`endif
