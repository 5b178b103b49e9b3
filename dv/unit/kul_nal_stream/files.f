-f rtl/common.f
rtl/bitstream/kul_nal_stream.sv
dv/unit/kul_nal_stream/tb_kul_nal_stream.sv
formal/kul_nal_stream_checker.sv
dv/unit/kul_nal_stream/kul_nal_stream_binds.sv
