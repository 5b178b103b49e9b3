# kul_nal_stream with one data bit compared: byte order, tlast at every unit end, and
# closed packets across stops, unbounded (k-induction at depth 3 over the lemmas of the
# props file). The cover task reaches a tracked unit end under backpressure and a packet
# cut by a stop, within 24 cycles.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc boolector

[script]
read_slang -D SYNTHESIS kul_pkg.sv kul_nal_stream.sv kul_nal_stream_checker.sv kul_nal_stream_props.sv --top kul_nal_stream_props
prep -top kul_nal_stream_props

[files]
../rtl/common/kul_pkg.sv
../rtl/bitstream/kul_nal_stream.sv
kul_nal_stream_checker.sv
kul_nal_stream_props.sv
