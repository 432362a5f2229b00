"""Clock and reset shared by the link unit benches."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer


# Inputs of every bench in tb_link; all are held at zero unless a test drives them
BENCH_INPUTS = {
    "u_ob_read": ("max_read_request_i", "tag_limit_i", "ten_bit_tags_i", "requester_id_i",
                  "rd_req_valid_i", "rd_id_i",
                  "rd_addr_i", "rd_len_i", "rd_size_i", "rd_burst_i", "rd_flush_i", "rd_kind_i",
                  "free_valid_i", "free_tag_i", "reserve_grant_i", "np_ready_i", "cfg_retire_i",
                  "cfg_wr_valid_i", "cfg_wr_id_i", "cfg_wr_addr_i", "cfg_wr_kind_i",
                  "cfg_wr_first_be_i", "cfg_wr_data_i", "crs_reissue_i"),
    "u_fc_manager": ("link_up_i", "update_valid_i", "update_init_i", "update_class_i",
                     "update_hdr_i", "update_data_i", "tx_need_valid_i", "tx_need_hdr_i",
                     "tx_need_data_i", "tx_consume_valid_i", "tx_consume_class_i",
                     "tx_consume_data_i", "rx_take_valid_i", "rx_take_class_i", "rx_take_data_i",
                     "rx_release_valid_i", "rx_release_class_i", "rx_release_data_i"),
    "u_tx_path": ("link_up_i", "update_valid_i", "update_init_i", "update_class_i",
                  "update_hdr_i", "update_data_i", "np_valid_i", "np_hdr_i", "np_data_i", "posted_seq_i",
                  "posted_sent_seq_i", "posted_valid_i", "posted_hdr_i", "posted_data_i",
                  "posted_sop_i", "posted_eop_i", "posted_dw_count_i", "cpl_valid_i",
                  "cpl_hdr_i", "cpl_data_i", "cpl_sop_i", "cpl_eop_i", "cpl_dw_count_i",
                  "tx_ready_i"),
    "u_rx_parser": ("requester_id_i", "max_payload_i", "contained_i", "posted_room_i",
                    "np_room_i", "rx_valid_i", "rx_hdr_i", "rx_data_i", "rx_sop_i", "rx_eop_i",
                    "rx_dw_count_i", "cpl_ready_i"),
}


BENCH_INPUTS["u_ob_read_wide"] = BENCH_INPUTS["u_ob_read"]
BENCH_INPUTS["u_rx_parser_wide"] = BENCH_INPUTS["u_rx_parser"]


async def start_clock(top):
    """Every bench idle, reset low before the first edge, then a 2 ns clock."""
    top.rst_ni.value = 0
    top.clk_i.value = 0
    for bench, names in BENCH_INPUTS.items():
        for name in names:
            getattr(getattr(top, bench), name).value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(top.clk_i, 2, unit="ns").start(start_high=False))


async def pulse_reset(top, cycles=3):
    """Reset for some cycles; returns at the falling edge where reset ends."""
    top.rst_ni.value = 0
    for _ in range(cycles):
        await RisingEdge(top.clk_i)
    await FallingEdge(top.clk_i)
    top.rst_ni.value = 1
