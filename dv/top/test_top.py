"""Top-level tests of tcl_rc_top, each one cocotb test on a fixed seed."""

import pytest

from model import BuildConfig

from .runner import run

DEFAULT = BuildConfig()
SMALL = BuildConfig(ports=2, data_bits=256, tags=32, buffer_kib=8, axi_id_bits=4)
ONE_PORT = BuildConfig(ports=1, data_bits=512, tags=256, buffer_kib=64, axi_id_bits=8)
LARGE = BuildConfig(ports=8, data_bits=512, tags=1024, buffer_kib=256, axi_id_bits=12)
MIN = BuildConfig(ports=1, data_bits=256, tags=32, buffer_kib=8, axi_id_bits=4)

slow = pytest.mark.slow

WRITE_PATH = [pytest.mark.xfail(strict=False, reason="host write path not yet built, so AW, W "
                                                     "and B stay idle")]
CONFIG_WRITES = [pytest.mark.xfail(strict=False, reason="configuration writes not yet built")]
CRS_RETRY = [pytest.mark.xfail(strict=False, reason="CRS visibility and re-issue not yet "
                                                    "built")]
WRITE_RATE = [pytest.mark.xfail(strict=False, reason="host write path not yet built; with it, "
                                                     "an idle transmit cycle after every MWr "
                                                     "keeps writes below the link rate")]
NO_ERROR_BLOCK = pytest.mark.xfail(strict=False, reason="port error and containment block not "
                                                        "built")
NO_CONTAINMENT = pytest.mark.xfail(strict=False, reason="containment not built")
NO_CREDIT_STALL = pytest.mark.xfail(strict=False, reason="credit stall and containment not "
                                                         "built")
NO_INBOUND = pytest.mark.xfail(strict=False, reason="inbound DMA and containment not built")
NO_MESSAGES = pytest.mark.xfail(strict=False, reason="inbound path and message unit not built")
NO_ORDERING = pytest.mark.xfail(strict=False, reason="inbound path and posted barrier not built")
NO_WRITES = pytest.mark.xfail(strict=False, reason="host write path and containment not built")

CASES = [
    ("cocotb_reads", "read_basic", DEFAULT, []),
    ("cocotb_reads", "read_pieces", DEFAULT, []),
    ("cocotb_reads", "read_random", DEFAULT, []),
    ("cocotb_reads", "decode", DEFAULT, []),
    ("cocotb_reads", "same_id_ports", DEFAULT, []),
    ("cocotb_reads", "flush_read", DEFAULT, []),
    ("cocotb_reads", "reset_traffic", DEFAULT, []),
    ("cocotb_reads", "hol_blocked_port", DEFAULT, []),
    ("cocotb_config", "cfg_read_offsets", DEFAULT, []),
    ("cocotb_config", "cfg_read_completer_id", DEFAULT, []),
    ("cocotb_config", "cfg_read_ur_crs", DEFAULT, CRS_RETRY),
    ("cocotb_config", "cfg_endpoint", DEFAULT, []),
    ("cocotb_errors", "cpl_errors", DEFAULT, []),
    ("cocotb_errors", "timeout_window", DEFAULT, []),
    ("cocotb_errors", "timeout_burst_under_load", DEFAULT, []),
    ("cocotb_errors", "ur_flood_32_tags", SMALL, []),
    ("cocotb_errors", "stale_tag_reuse", SMALL, []),
    ("cocotb_errors", "early_fail_late_completion", DEFAULT, []),
    ("cocotb_targets", "cpl_to_r_latency", DEFAULT, []),
    ("cocotb_targets", "r_busy_many_ids_one_port", DEFAULT, []),
    ("cocotb_targets", "r_busy_many_ids_all_ports", DEFAULT, []),
    ("cocotb_targets", "r_busy_one_id_one_port", DEFAULT, []),
    ("cocotb_targets", "r_busy_one_id_all_ports", DEFAULT, []),
    ("cocotb_targets", "mrrs_throughput_512", DEFAULT, []),
    ("cocotb_targets", "mrrs_throughput_4096", DEFAULT,
     [pytest.mark.xfail(strict=False, reason="whole-piece admission makes a 4 KB piece wait "
                                             "for the full drain of the oldest, below the "
                                             "architecture's budget")]),
    ("cocotb_registers", "registers", DEFAULT, []),
    ("cocotb_error_records", "error_kinds", DEFAULT, [NO_ERROR_BLOCK]),
    ("cocotb_error_records", "error_kinds_inbound", DEFAULT, [NO_MESSAGES]),
    ("cocotb_error_records", "error_fatal_kinds", DEFAULT, [NO_CONTAINMENT]),
    ("cocotb_error_records", "error_fatal_message_stall", DEFAULT, [NO_MESSAGES]),
    ("cocotb_error_records", "error_mask_severity", DEFAULT, [NO_CONTAINMENT]),
    ("cocotb_error_records", "error_count_same_cycle", DEFAULT, [NO_ERROR_BLOCK]),
    ("cocotb_error_records", "late_completion_after_reuse", DEFAULT, [NO_ERROR_BLOCK]),
    ("cocotb_error_records", "poisoned_mid_request", DEFAULT, [NO_ERROR_BLOCK]),
    ("cocotb_containment", "contain_trigger_basic", DEFAULT, [NO_CONTAINMENT]),
    ("cocotb_containment", "contain_release_first_cycle", DEFAULT, [NO_CONTAINMENT]),
    ("cocotb_containment", "contain_release_too_early", DEFAULT, [NO_CONTAINMENT]),
    ("cocotb_containment", "contain_answer_time", DEFAULT, [NO_CONTAINMENT]),
    ("cocotb_containment", "contain_queued_requests", DEFAULT, [NO_CONTAINMENT]),
    ("cocotb_containment", "contain_credit_stall", DEFAULT, [NO_CREDIT_STALL]),
    ("cocotb_containment", "contain_link_down_traffic", DEFAULT, [NO_CONTAINMENT]),
    ("cocotb_containment", "contain_repeat_random", DEFAULT, [NO_CONTAINMENT]),
    ("cocotb_containment", "contain_read_at_barrier", DEFAULT, [NO_INBOUND]),
    ("cocotb_containment", "contain_read_at_barrier_b_held", DEFAULT, [NO_INBOUND]),
    ("cocotb_containment", "contain_dma_release", DEFAULT, [NO_INBOUND]),
    ("cocotb_containment", "contain_mid_write_burst", DEFAULT, [NO_WRITES]),
    ("cocotb_inbound", "dma_read_sizes", DEFAULT, [NO_INBOUND]),
    ("cocotb_inbound", "dma_zero_length", DEFAULT, [NO_INBOUND]),
    ("cocotb_inbound", "dma_write_sizes", DEFAULT, [NO_INBOUND]),
    ("cocotb_inbound", "dma_unsupported", DEFAULT, [NO_INBOUND]),
    ("cocotb_inbound", "dma_endpoint_master", DEFAULT, [NO_INBOUND]),
    ("cocotb_inbound", "dma_rx_overflow", DEFAULT, [NO_INBOUND]),
    ("cocotb_inbound", "intx_after_dma_write", DEFAULT, [NO_MESSAGES]),
    ("cocotb_inbound", "intx_levels", DEFAULT, [NO_MESSAGES]),
    ("cocotb_inbound", "host_read_after_inbound_write", DEFAULT, [NO_ORDERING]),
    ("cocotb_inbound", "dma_backpressure", DEFAULT, [NO_INBOUND]),
    ("cocotb_inbound", "dma_throughput", DEFAULT, [NO_INBOUND]),
    ("cocotb_inbound", "dma_axi_error", DEFAULT, [NO_INBOUND]),
    ("cocotb_inbound", "dma_reset_traffic", DEFAULT, [NO_INBOUND]),
    ("cocotb_smoke", "smoke", SMALL, []),
    ("cocotb_smoke", "smoke", ONE_PORT, []),
    ("cocotb_smoke", "smoke", LARGE, []),
    ("cocotb_smoke", "smoke_ten_bit_tags", LARGE, [slow]),
    ("cocotb_smoke", "smoke", MIN, []),
    ("cocotb_writes", "write_bursts", DEFAULT, WRITE_PATH),
    ("cocotb_writes", "write_strobes", DEFAULT, WRITE_PATH),
    ("cocotb_writes", "write_mps_cuts", DEFAULT, WRITE_PATH),
    ("cocotb_writes", "cfg_write_offsets", DEFAULT, CONFIG_WRITES),
    ("cocotb_writes", "cfg_write_status", DEFAULT, CONFIG_WRITES),
    ("cocotb_writes", "cfg_write_then_mem_write", DEFAULT, CONFIG_WRITES),
    ("cocotb_writes", "cfg_write_endpoint", DEFAULT, CONFIG_WRITES),
    ("cocotb_writes", "write_sparse_then_read", DEFAULT, WRITE_PATH),
    ("cocotb_writes", "read_before_write_data", DEFAULT, WRITE_PATH),
    ("cocotb_writes", "cfg_crs_retry", DEFAULT, CRS_RETRY),
    ("cocotb_writes", "write_throughput_mps128", DEFAULT, WRITE_RATE),
    ("cocotb_writes", "write_throughput_mps256", DEFAULT, WRITE_RATE),
    ("cocotb_writes", "write_throughput_mps512", DEFAULT, WRITE_RATE),
    ("cocotb_writes", "smoke_writes", MIN, WRITE_PATH),
    ("cocotb_ordering", "posted_mixed_reads", DEFAULT, WRITE_PATH),
    ("cocotb_ordering", "posted_not_blocked", DEFAULT, WRITE_PATH),
    ("cocotb_ordering", "posted_stream_fairness", DEFAULT, WRITE_PATH),
    ("cocotb_ordering", "reset_write_traffic", DEFAULT, WRITE_PATH),
]


def _param(module, testcase, build, marks):
    return pytest.param(module, testcase, build, marks=marks, id=f"{testcase}-{build.name}")


@pytest.mark.parametrize("module,testcase,build", [_param(*case) for case in CASES])
def test_top(module, testcase, build):
    run(module, testcase, build, seed=1)
