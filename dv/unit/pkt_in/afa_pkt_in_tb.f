rtl/afa_pkg.sv
rtl/if/afa_adm_if.sv
rtl/if/afa_enq_if.sv
rtl/if/afa_reg_if.sv
rtl/if/afa_aged_if.sv
rtl/lib/afa_ram_1rw.sv
rtl/afa_pkt_in_sysport.sv
rtl/afa_pkt_in_segment.sv
rtl/afa_pkt_in_crc.sv
rtl/afa_pkt_in.sv
rtl/check/afa_pkt_in_check.sv
dv/unit/pkt_in/afa_pkt_in_tb.sv
