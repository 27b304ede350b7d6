-f rtl/zq_iq.f
syn/zq_iq_top_reduced.sv
