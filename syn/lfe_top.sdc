# Times are in picoseconds, the unit of the ASAP7 standard-cell libraries.

# CLOCK
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# The interface specification gives no port timing, so the far side of every port takes a
# fifth of the period. The minimum delays stand for the fastest launch of a neighbouring
# flop and the hold time of a capturing one.
set port_max_delay [expr {$clock_period * 0.2}]
set input_min_delay 50
set output_min_delay 20

set input_ports [get_ports {
  rst_n
  hart_id
  s_redirect_valid
  s_redirect_kind
  s_redirect_ftq_valid
  s_redirect_ftq_idx
  s_redirect_slot
  s_redirect_pc
  s_redirect_rvc
  s_redirect_xfer
  s_redirect_taken
  s_redirect_target
  s_commit_valid
  s_commit_ftq_idx
  s_ctx_priv
  s_ctx_satp
  s_fencei_valid
  s_sfence_valid
  s_sfence_addr_valid
  s_sfence_addr
  s_sfence_asid_valid
  s_sfence_asid
  m_axi_arready
  m_axi_rvalid
  m_axi_rid
  m_axi_rdata
  m_axi_rresp
  m_axi_rlast
  s_inval_valid
  s_inval_addr
  m_ptw_req_ready
  s_ptw_resp_valid
  s_ptw_resp_pte
  s_ptw_resp_level
  s_ptw_resp_status
  m_uop_ready
  s_reg_valid
  s_reg_write
  s_reg_addr
  s_reg_wdata
}]

set_input_delay -clock clk -max $port_max_delay $input_ports
set_input_delay -clock clk -min $input_min_delay $input_ports
set_output_delay -clock clk -max $port_max_delay [all_outputs]
set_output_delay -clock clk -min $output_min_delay [all_outputs]

# RESET
# The reset net is not buffered before placement, so only data paths are timed until then.
set_false_path -from [get_ports rst_n]
