# HOLD BUFFER BUDGET
# A unit run launches its inputs 0.5 ns after an ideal clock edge, while its
# flops see the whole insertion delay of the clock tree, so the first flop
# behind every input bit needs hold buffers. Units with wide input ports (ctx
# registers the events of every engine) need more of them than the repair's
# default budget of 20 % of the instances.
if {[info commands svr_stock_repair_timing] eq {}} {
  rename repair_timing svr_stock_repair_timing
  proc repair_timing {args} {
    svr_stock_repair_timing -max_buffer_percent 50 {*}$args
  }
}
