-f rtl/zq_adc_fe.f
syn/zq_adc_feedline_reduced.sv
