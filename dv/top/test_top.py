"""Top-level tests of tcl_rc_top, each one cocotb test on a fixed seed."""

import pytest

from model import BuildConfig

from .runner import run

DEFAULT = BuildConfig()
SMALL = BuildConfig(ports=2, data_bits=256, tags=32, buffer_kib=8, axi_id_bits=4)
ONE_PORT = BuildConfig(ports=1, data_bits=512, tags=256, buffer_kib=64, axi_id_bits=8)
LARGE = BuildConfig(ports=8, data_bits=512, tags=1024, buffer_kib=256, axi_id_bits=12)
MIN = BuildConfig(ports=1, data_bits=256, tags=32, buffer_kib=8, axi_id_bits=4)

# Left out of make test: target measurements, long soaks, repeats and extra builds
regress = pytest.mark.regress


def known(reason):
    return [pytest.mark.xfail(strict=False, reason=reason)]


CASES = [
    ("cocotb_reads", "read_basic", DEFAULT, []),
    ("cocotb_reads", "read_pieces", DEFAULT, []),
    ("cocotb_reads", "read_random", DEFAULT, []),
    ("cocotb_reads", "decode", DEFAULT, []),
    ("cocotb_reads", "same_id_ports", DEFAULT, []),
    ("cocotb_reads", "flush_read", DEFAULT, []),
    ("cocotb_reads", "reset_traffic", DEFAULT, []),
    ("cocotb_reads", "hol_blocked_port", DEFAULT, []),
    ("cocotb_reads", "held_read_same_bytes", DEFAULT, []),
    ("cocotb_reads", "held_read_behind_queued_reads", DEFAULT, []),
    ("cocotb_reads", "held_read_released_before_queued_read", DEFAULT, []),
    ("cocotb_reads", "held_read_with_full_read_queue", DEFAULT, []),
    ("cocotb_reads", "held_read_with_31_waiting", DEFAULT, []),
    ("cocotb_config", "cfg_read_offsets", DEFAULT, []),
    ("cocotb_config", "cfg_read_completer_id", DEFAULT, []),
    ("cocotb_config", "cfg_read_ur_crs", DEFAULT, []),
    ("cocotb_config", "cfg_endpoint", DEFAULT, []),
    ("cocotb_errors", "cpl_errors", DEFAULT, []),
    ("cocotb_errors", "timeout_window", DEFAULT, [regress]),
    ("cocotb_errors", "timeout_burst_under_load", DEFAULT, []),
    ("cocotb_errors", "ur_flood_32_tags", SMALL, []),
    ("cocotb_errors", "stale_tag_reuse", SMALL, []),
    ("cocotb_errors", "early_fail_late_completion", DEFAULT, []),
    ("cocotb_targets", "cpl_to_r_latency", DEFAULT, [regress]),
    ("cocotb_targets", "r_busy_many_ids_one_port", DEFAULT, []),
    ("cocotb_targets", "r_busy_many_ids_all_ports", DEFAULT, []),
    ("cocotb_targets", "r_busy_one_id_one_port", DEFAULT, []),
    ("cocotb_targets", "r_busy_one_id_all_ports", DEFAULT, []),
    ("cocotb_targets", "r_busy_one_id_one_port_64_bytes", DEFAULT,
     known("256 tags of 64 bytes hold about a third of what 800 cycles of latency need")),
    ("cocotb_targets", "mrrs_throughput_128", DEFAULT,
     known("256 tags of 128 bytes hold about half of what 2 us of latency needs")),
    ("cocotb_targets", "mrrs_throughput_256", DEFAULT, []),
    ("cocotb_targets", "mrrs_throughput_512", DEFAULT, []),
    ("cocotb_targets", "mrrs_throughput_1024", DEFAULT, []),
    ("cocotb_targets", "mrrs_throughput_2048", DEFAULT, []),
    ("cocotb_targets", "mrrs_throughput_4096", DEFAULT, []),
    ("cocotb_registers", "registers", DEFAULT, []),
    ("cocotb_error_records", "error_kinds", DEFAULT, []),
    ("cocotb_error_records", "error_kinds_inbound", DEFAULT, []),
    ("cocotb_error_records", "error_fatal_kinds", DEFAULT, []),
    ("cocotb_error_records", "error_fatal_message_stall", DEFAULT, []),
    ("cocotb_error_records", "error_mask_severity", DEFAULT, []),
    ("cocotb_error_records", "error_count_same_cycle", DEFAULT, []),
    ("cocotb_error_records", "late_completion_after_reuse", DEFAULT, []),
    ("cocotb_error_records", "poisoned_mid_request", DEFAULT, []),
    ("cocotb_containment", "contain_trigger_basic", DEFAULT, []),
    ("cocotb_containment", "contain_release_first_cycle", DEFAULT, []),
    ("cocotb_containment", "contain_release_too_early", DEFAULT, []),
    ("cocotb_containment", "contain_answer_time", DEFAULT, []),
    ("cocotb_containment", "contain_answer_time_fatal_error", DEFAULT, []),
    ("cocotb_containment", "contain_answer_time_err_fatal", DEFAULT, []),
    ("cocotb_containment", "contain_answer_time_link_down", DEFAULT, []),
    ("cocotb_containment", "contain_answer_time_credit_stall", DEFAULT, []),
    ("cocotb_containment", "contain_answer_time_fatal_error_all_ports", DEFAULT, [regress]),
    ("cocotb_containment", "contain_answer_time_err_fatal_all_ports", DEFAULT, [regress]),
    ("cocotb_containment", "contain_answer_time_link_down_all_ports", DEFAULT, [regress]),
    ("cocotb_containment", "contain_queued_requests", DEFAULT, []),
    ("cocotb_containment", "contain_credit_stall", DEFAULT, []),
    ("cocotb_containment", "contain_link_down_traffic", DEFAULT, [regress]),
    ("cocotb_containment", "contain_r_busy_other_ports", DEFAULT, [regress]),
    ("cocotb_containment", "contain_repeat_random", DEFAULT, [regress]),
    ("cocotb_containment", "contain_write_refused_at_release", DEFAULT, []),
    ("cocotb_containment", "contain_read_at_barrier", DEFAULT, []),
    ("cocotb_containment", "contain_read_at_barrier_b_held", DEFAULT, []),
    ("cocotb_containment", "contain_dma_release", DEFAULT, []),
    ("cocotb_containment", "contain_mid_write_burst", DEFAULT, []),
    ("cocotb_containment", "contain_release_queued_read", DEFAULT, []),
    ("cocotb_containment", "contain_aw_head_credit_stall", DEFAULT, []),
    ("cocotb_inbound", "dma_read_sizes", DEFAULT, []),
    ("cocotb_inbound", "dma_zero_length", DEFAULT, []),
    ("cocotb_inbound", "dma_write_sizes", DEFAULT, []),
    ("cocotb_inbound", "dma_unsupported", DEFAULT, []),
    ("cocotb_inbound", "decode_error_same_cycle", DEFAULT, []),
    ("cocotb_inbound", "dma_endpoint_master", DEFAULT, []),
    ("cocotb_inbound", "dma_rx_overflow", DEFAULT, []),
    ("cocotb_inbound", "intx_after_dma_write", DEFAULT, []),
    ("cocotb_inbound", "intx_levels", DEFAULT, []),
    ("cocotb_inbound", "host_read_after_inbound_write", DEFAULT, []),
    ("cocotb_inbound", "dma_backpressure", DEFAULT, []),
    ("cocotb_inbound", "dma_throughput", DEFAULT, []),
    ("cocotb_inbound", "dma_throughput_four_ports", DEFAULT, [regress]),
    ("cocotb_inbound", "dma_axi_error", DEFAULT, []),
    ("cocotb_inbound", "dma_reset_traffic", DEFAULT, []),
    ("cocotb_inbound", "dma_write_above_mps", DEFAULT, []),
    ("cocotb_inbound", "dma_poisoned_write", DEFAULT, []),
    ("cocotb_inbound", "device_read_after_own_write", DEFAULT, []),
    ("cocotb_inbound", "msi_after_dma_write", DEFAULT, []),
    ("cocotb_inbound", "msix_records", DEFAULT, []),
    ("cocotb_inbound", "record_backpressure", DEFAULT, []),
    ("cocotb_inbound", "err_messages", DEFAULT, []),
    ("cocotb_inbound", "intx_overlap", DEFAULT, []),
    ("cocotb_inbound", "intx_held_stream", DEFAULT, []),
    ("cocotb_inbound", "event_records_held_stream", DEFAULT, []),
    ("cocotb_inbound", "dma_window", DEFAULT, []),
    ("cocotb_inbound", "dma_completion_order", DEFAULT, []),
    ("cocotb_inbound", "dma_malformed_requests", DEFAULT, []),
    ("cocotb_inbound", "dma_slow_slave", DEFAULT, []),
    ("cocotb_inbound", "dma_throughput_two_slaves", DEFAULT, [regress]),
    ("cocotb_inbound", "dma_throughput_write_round_trip", DEFAULT, [regress]),
    ("cocotb_inbound", "dma_ordered_write_poll", DEFAULT, []),
    ("cocotb_inbound", "dma_throughput_write_order", DEFAULT, [regress]),
    ("cocotb_inbound", "dma_read_sizes", SMALL, [regress]),
    ("cocotb_inbound", "dma_write_sizes", SMALL, [regress]),
    ("cocotb_inbound", "dma_throughput", SMALL, [regress]),
    ("cocotb_inbound", "msix_records", SMALL, [regress]),
    ("cocotb_smoke", "smoke", SMALL, []),
    ("cocotb_smoke", "smoke", ONE_PORT, []),
    ("cocotb_smoke", "smoke", LARGE, []),
    ("cocotb_smoke", "smoke_ten_bit_tags", LARGE, [regress]),
    ("cocotb_smoke", "smoke", MIN, []),
    ("cocotb_writes", "write_bursts", DEFAULT, []),
    ("cocotb_writes", "write_strobes", DEFAULT, []),
    ("cocotb_writes", "write_mps_cuts", DEFAULT, []),
    ("cocotb_writes", "cfg_write_offsets", DEFAULT, []),
    ("cocotb_writes", "cfg_write_status", DEFAULT, []),
    ("cocotb_writes", "cfg_write_then_mem_write", DEFAULT, []),
    ("cocotb_writes", "cfg_write_endpoint", DEFAULT, []),
    ("cocotb_writes", "write_sparse_then_read", DEFAULT, []),
    ("cocotb_writes", "read_before_write_data", DEFAULT, []),
    ("cocotb_writes", "cfg_crs_retry", DEFAULT, []),
    ("cocotb_writes", "write_throughput_mps128", DEFAULT, [regress]),
    ("cocotb_writes", "write_throughput_mps256", DEFAULT, [regress]),
    ("cocotb_writes", "write_throughput_mps512", DEFAULT, [regress]),
    ("cocotb_writes", "smoke_writes", MIN, []),
    ("cocotb_ordering", "posted_mixed_reads", DEFAULT, []),
    ("cocotb_ordering", "posted_not_blocked", DEFAULT, []),
    ("cocotb_ordering", "completion_credits_ro", DEFAULT, []),
    ("cocotb_ordering", "posted_stream_fairness", DEFAULT, [regress]),
    ("cocotb_ordering", "reset_write_traffic", DEFAULT, []),
    ("cocotb_p2p", "peer_write_basic", DEFAULT, []),
    ("cocotb_p2p", "peer_read_basic", DEFAULT, []),
    ("cocotb_p2p", "peer_read_reserve", DEFAULT, []),
    ("cocotb_p2p", "peer_read_target_dies", DEFAULT, []),
    ("cocotb_p2p", "peer_write_then_host_read", DEFAULT, []),
    ("cocotb_p2p", "peer_ro_ido", DEFAULT, []),
    ("cocotb_p2p", "peer_disabled_ur", DEFAULT, []),
    ("cocotb_p2p", "peer_weights", DEFAULT, []),
    ("cocotb_p2p", "peer_contained_source", DEFAULT, []),
    ("cocotb_p2p", "peer_unexpected_cpl", DEFAULT, []),
    ("cocotb_p2p", "peer_throughput", DEFAULT, [regress]),
    ("cocotb_latency_corners", "cfg_write_beside_one_beat_reads", DEFAULT,
     known("a configuration write released from its barrier as a one-beat read commits takes "
           "a ready FIFO pop, so the next read's first R beat comes 9 cycles after its final "
           "beat")),
    ("cocotb_latency_corners", "barrier_release_beside_commit", DEFAULT, []),
]


def _param(module, testcase, build, marks):
    return pytest.param(module, testcase, build, marks=marks, id=f"{testcase}-{build.name}")


@pytest.mark.parametrize("module,testcase,build", [_param(*case) for case in CASES])
def test_top(module, testcase, build):
    run(module, testcase, build, seed=1)
