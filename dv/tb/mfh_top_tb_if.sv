// Ports of the block under test, shared by the bench processes and the test environment.
interface mfh_top_tb_if;
  import mfh_pkg::*;

  // DUT PORTS
  logic clk;
  logic rst_ni;
  logic [TIME_W-1:0] time_ns_i;
  logic time_step_i;
  logic [BEAT_W-1:0] s_axis_tdata_i;
  logic [KEEP_W-1:0] s_axis_tkeep_i;
  logic s_axis_tlast_i;
  logic s_axis_tvalid_i;
  logic s_axis_tready_o;
  logic [BEAT_W-1:0] m_axis_tdata_o;
  logic [KEEP_W-1:0] m_axis_tkeep_o;
  logic m_axis_tlast_o;
  logic m_axis_tuser_o;
  logic m_axis_tvalid_o;
  logic m_axis_tready_i;
  logic [BEAT_W-1:0] pre_data_o;
  logic pre_valid_o;
  logic pre_first_o;
  logic pre_last_o;
  logic pre_abort_o;
  logic [SYM_W-1:0] pre_symbol_o;
  logic [BEAT_W-1:0] comb_data_i;
  logic comb_valid_i;
  logic comb_first_i;
  logic [SYM_W-1:0] comb_symbol_i;
  logic comb_ready_o;
  logic psel_i;
  logic penable_i;
  logic pwrite_i;
  logic [APB_AW-1:0] paddr_i;
  logic [APB_DW-1:0] pwdata_i;
  logic [APB_DW/8-1:0] pstrb_i;
  logic [2:0] pprot_i;
  logic [APB_DW-1:0] prdata_o;
  logic pready_o;
  logic pslverr_o;
  logic irq_o;
  int cyc;
endinterface
