// ut_dv_pkg: the classes of the top-level bench, one per file, in dependency order:
// agents (memory model, APB, stream), the reference model, coverage, scoreboards, the
// environment with its software layer, and the tests.
package ut_dv_pkg;
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_reg_pkg::*;

  typedef class ut_exp_desc;
  typedef class ut_cov;

  // agents
  `include "ut_dv_types.svh"
  `include "ut_dv_report.svh"
  `include "ut_rng.svh"
  `include "ut_mem.svh"
  `include "ut_axi_port_cfg.svh"
  `include "ut_axi_burst.svh"
  `include "ut_axi_stats.svh"
  `include "ut_axi_observer.svh"
  `include "ut_axi_mem_port.svh"
  `include "ut_axi_master.svh"
  `include "ut_apb_master.svh"
  `include "ut_apb_slave.svh"
  `include "ut_axis_pkt.svh"
  `include "ut_axis_observer.svh"
  `include "ut_drain_flags.svh"
  `include "ut_axis_sink.svh"
  `include "ut_axis_source.svh"
  `include "ut_axis_collect.svh"
  // reference model
  `include "ut_desc.svh"
  `include "ut_cpl_rec.svh"
  `include "ut_exp_pkt.svh"
  `include "ut_exp_desc.svh"
  `include "ut_addr_gen.svh"
  `include "ut_model_chan.svh"
  `include "ut_cov.svh"
  `include "ut_model.svh"
  // scoreboards
  `include "ut_irq_sb.svh"
  `include "ut_egress_sb.svh"
  `include "ut_cpl_sb.svh"
  `include "ut_mem_sb.svh"
  // environment
  `include "ut_axi_mon.svh"
  `include "ut_sw_driver.svh"
  `include "ut_env.svh"
  // tests
  `include "ut_test_base.svh"
  `include "ut_test_selftest_apb.svh"
  `include "ut_test_selftest_mem.svh"
  `include "ut_test_selftest_stream.svh"
  `include "ut_test_selftest_model.svh"
  `include "ut_test_selftest_sb.svh"
  `include "ut_test_mm2s_smoke.svh"
  `include "ut_test_mm2s_aligned.svh"
  `include "ut_test_mm2s_unaligned.svh"
  `include "ut_test_mm2s_4k.svh"
  `include "ut_test_mm2s_gather.svh"
  `include "ut_test_mm2s_all_channels.svh"
  `include "ut_test_mm2s_backpressure.svh"
  `include "ut_test_mm2s_ring_wrap.svh"
  `include "ut_test_mm2s_early_errors.svh"
  `include "ut_test_mm2s_3d.svh"
  `include "ut_test_mm2s_keyhole.svh"
  `include "ut_test_mm2s_read_errors.svh"
  `include "ut_test_mm2s_doorbell_early.svh"
  `include "ut_test_mm2s_drain.svh"
  `include "ut_test_mm2s_reset_traffic.svh"
  `include "ut_test_mm2s_random.svh"
  `include "ut_test_mm2s_irq.svh"
  `include "ut_test_perf_egress.svh"
  `include "ut_test_perf_doorbell.svh"
  `include "ut_test_perf_fetch_to_data.svh"
  `include "ut_test_perf_cpl.svh"
  `include "ut_test_req_halt_gather.svh"
  `include "ut_test_req_drain_early_err.svh"
  `include "ut_test_req_rderr_halt.svh"
  `include "ut_test_req_abort_lat.svh"
  `include "ut_test_req_sink_stall.svh"
  `include "ut_test_mm2s_drain_open.svh"
  `include "ut_test_sel.svh"
endpackage
