# Elmshorn-TSN timing constraints (time unit ps, ASAP7)

# Clocks
set core_period 1876
set rx_period 6400
create_clock -name core_clk -period $core_period [get_ports core_clk]

# Count the ports from the receive clocks, so a reduced size needs no edit
set num_ports [llength [get_ports {rx_clk[*]}]]
if {$num_ports < 1} {
  error "ets_top.sdc: no receive clock ports rx_clk\[*\] found"
}
for {set p 0} {$p < $num_ports} {incr p} {
  create_clock -name rx_clk_$p -period $rx_period [get_ports "rx_clk\[$p\]"]
}

# Crossings
# Every domain is asynchronous to every other, and every crossing is a
# wrapper instance: a synchronizer, a gray-coded FIFO pointer or a held bus
# sampled after its toggle has crossed. A pointer, toggle or request into a
# synchronizer is bounded by one period of its source clock, so successive
# changes of a gray pointer reach the destination in order. The domains are
# not declared as asynchronous clock groups, because a group would make
# these paths false and override the bound. Hold is not checked between the
# domains.
set rx_clocks [list]
for {set p 0} {$p < $num_ports} {incr p} {
  lappend rx_clocks rx_clk_$p
}
foreach rx_clock $rx_clocks {
  set_max_delay -ignore_clock_latency $core_period \
    -from [get_clocks core_clk] -to [get_clocks $rx_clock]
  set_max_delay -ignore_clock_latency $rx_period \
    -from [get_clocks $rx_clock] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks $rx_clock]
  set_false_path -hold -from [get_clocks $rx_clock] -to [get_clocks core_clk]
}

# Held data into the core
# The core takes a FIFO word, a held bus of ets_sync_bus or ets_sync_held
# as soon as the qualifier has passed its two synchronizer stages, which can
# be two core periods after the launching receive edge when the qualifier's
# own path is short. These data paths are bounded by one core period
# instead of the receive period, so the word is stable a period before it
# is sampled. The cells are named by pattern because a receive clock alone
# does not tell data from a pointer. Each pattern must match, or the bound
# would be lost without a word. The acknowledge bus of the crossing holds a
# constant, which synthesis removes, so it has no pattern.
set rx_held_patterns {
  *u_start_fifo*storage* *u_data_fifo*storage* *u_end_fifo*storage*
  *u_sample_bus*src_hold* *held_sfd_q* *held_cut_q*
}
set rx_held_cells [list]
foreach pattern $rx_held_patterns {
  set cells [get_cells -quiet -hierarchical $pattern]
  if {[llength $cells] == 0} {
    error "ets_top.sdc: no held crossing data matches $pattern"
  }
  set rx_held_cells [concat $rx_held_cells $cells]
}
set_max_delay -ignore_clock_latency $core_period \
  -from $rx_held_cells -to [get_clocks core_clk]

# Core-side ports: AXI and 1PPS out, a quarter period each way at most
# These delays count from the clock edge at the clock port. Once the tree
# is built, the layout counts each of them, minimum and maximum, from the
# clock's arrival at a register of this block (syn/pnr/io_reference.tcl),
# because the flops on the far side of every port of the top, the PCS
# behind the receive taps included, are clocked from the same clock,
# balanced with this block's tree.
set core_inputs [get_ports {s_axil_awvalid s_axil_awaddr* s_axil_awprot* s_axil_wvalid s_axil_wdata* s_axil_wstrb* s_axil_bready s_axil_arvalid s_axil_araddr* s_axil_arprot* s_axil_rready m_axi_awready m_axi_wready m_axi_bvalid m_axi_bid* m_axi_bresp*}]
set core_outputs [get_ports {s_axil_awready s_axil_wready s_axil_bvalid s_axil_bresp* s_axil_arready s_axil_rvalid s_axil_rdata* s_axil_rresp* m_axi_awvalid m_axi_awid* m_axi_awaddr* m_axi_awlen* m_axi_awsize* m_axi_awburst* m_axi_awcache* m_axi_awprot* m_axi_wvalid m_axi_wdata* m_axi_wstrb* m_axi_wlast m_axi_bready irq alarm* pps_out}]
set_input_delay -max [expr {$core_period * 0.25}] -clock core_clk $core_inputs
set_input_delay -min [expr {$core_period * 0.05}] -clock core_clk $core_inputs
set_output_delay -max [expr {$core_period * 0.25}] -clock core_clk $core_outputs
set_output_delay -min [expr {-$core_period * 0.05}] -clock core_clk $core_outputs

# Receive taps, each on its own clock
for {set p 0} {$p < $num_ports} {incr p} {
  set taps [get_ports "rx_valid\[$p\]"]
  for {set bit 0} {$bit < 64} {incr bit} {
    set taps [concat $taps [get_ports "rx_data\[[expr {$p * 64 + $bit}]\]"]]
  }
  for {set bit 0} {$bit < 8} {incr bit} {
    set taps [concat $taps [get_ports "rx_ctrl\[[expr {$p * 8 + $bit}]\]"]]
  }
  set_input_delay -max [expr {$rx_period * 0.3}] -clock rx_clk_$p $taps
  set_input_delay -min [expr {$rx_period * 0.05}] -clock rx_clk_$p $taps
}

# Asynchronous inputs: resets and 1PPS in are synchronized inside, so only
# their own flops are timed, from a path of at most a core period
set async_inputs [get_ports {core_rst_n rx_rst_n* pps_in}]
set_input_delay -max [expr {$core_period * 0.25}] -clock core_clk $async_inputs
set_input_delay -min 0 -clock core_clk $async_inputs
