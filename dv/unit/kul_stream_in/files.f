-f rtl/common.f
rtl/stream/kul_stream_in.sv
dv/unit/kul_stream_in/tb_kul_stream_in.sv
