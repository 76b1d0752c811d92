rtl/ldg_pkg.sv
rtl/ldg_mgmt_pkg.sv
rtl/ldg_async_fifo.sv
rtl/ldg_bcast.sv
rtl/ldg_cdc_bundle.sv
rtl/ldg_cdc_count.sv
rtl/ldg_crc16_row.sv
rtl/ldg_lane.sv
rtl/ldg_lane_rx.sv
rtl/ldg_lane_set.sv
rtl/ldg_lane_set_commit.sv
rtl/ldg_lane_set_lset_rx.sv
rtl/ldg_lane_set_lset_tx.sv
rtl/ldg_lane_set_policy.sv
rtl/ldg_lane_set_switch.sv
rtl/ldg_lane_set_table.sv
rtl/ldg_link_rx.sv
rtl/ldg_link_rx_check.sv
rtl/ldg_link_rx_seq.sv
rtl/ldg_link_rx_store.sv
rtl/ldg_link_rx_queue.sv
rtl/ldg_link_rx_request.sv
rtl/ldg_link_tx_pkg.sv
rtl/ldg_link_tx.sv
rtl/ldg_link_tx_credit.sv
rtl/ldg_link_tx_issue.sv
rtl/ldg_link_tx_loss.sv
rtl/ldg_link_tx_out.sv
rtl/ldg_link_tx_return.sv
rtl/ldg_link_tx_window.sv
rtl/ldg_mgmt.sv
rtl/ldg_mgmt_link.sv
rtl/ldg_mgmt_regs.sv
rtl/ldg_mlane_deskew_lane.sv
rtl/ldg_mlane_gearbox.sv
rtl/ldg_mlane_release.sv
rtl/ldg_mlane_row_former.sv
rtl/ldg_mlane_rx.sv
rtl/ldg_mlane_tx.sv
rtl/ldg_ram_1p.sv
rtl/ldg_ram_2p.sv
rtl/ldg_reset_reg.sv
rtl/ldg_retry_buf.sv
rtl/ldg_row_dec.sv
rtl/ldg_row_enc.sv
rtl/ldg_sched.sv
rtl/ldg_secded_dec.sv
rtl/ldg_secded_enc.sv
rtl/ldg_sync.sv
rtl/ldg_top.sv
rtl/ldg_vc_rr_arbiter.sv
rtl/ldg_vc_rx_buf.sv
rtl/ldg_vc_rx_fifo.sv
rtl/ldg_vc_rx_read.sv
rtl/ldg_vc_rx_write.sv
rtl/ldg_vc_session_link.sv
rtl/ldg_vc_session_user.sv
rtl/ldg_vc_tx_buf.sv
rtl/ldg_vc_tx_read.sv
rtl/ldg_vc_tx_write.sv
