rtl/stream/kul_stream_in.sv
rtl/stream/kul_stream_pass.sv
