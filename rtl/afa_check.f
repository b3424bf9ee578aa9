rtl/check/afa_link_check.sv
rtl/check/afa_ebuf_check.sv
rtl/check/afa_ebuf_release_check.sv
rtl/check/afa_ebuf_police_check.sv
rtl/check/afa_ebuf_out_check.sv
rtl/check/afa_ebuf_queue_check.sv
rtl/check/afa_pkt_in_check.sv
rtl/check/afa_csr_check.sv
rtl/check/afa_spray_check.sv
rtl/check/afa_spray_data_check.sv
rtl/check/afa_reorder_buffer_check.sv
rtl/check/afa_reorder_slice_check.sv
rtl/check/afa_reorder_expiry_check.sv
rtl/check/afa_reorder_timer_check.sv
rtl/check/afa_reorder_check.sv
rtl/check/afa_ibuf_check.sv
rtl/check/afa_free_list_check.sv
rtl/check/afa_ibuf_free_check.sv
rtl/check/afa_ebuf_free_check.sv
rtl/check/afa_reach_check.sv
rtl/check/afa_esched_check.sv
rtl/check/afa_esched_list_check.sv
rtl/check/afa_esched_trip_check.sv
rtl/check/afa_isched_check.sv
rtl/check/afa_isched_credit_check.sv
rtl/check/afa_isched_bound_check.sv
rtl/check/afa_isched_mcast_check.sv
rtl/check/afa_req_check.sv
rtl/check/afa_ram_1r1w_check.sv
rtl/check/afa_rxarb_queue_check.sv
rtl/check/afa_rxarb_check.sv
