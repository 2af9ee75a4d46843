[tasks]
chunk16
out16

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
chunk16: read_slang ura_pkg.sv ura_prt_strm_pkg.sv ura_prt_strm_ring.sv ura_prt_strm_ring_formal.sv --top ura_prt_strm_ring_formal -G BUF_BYTES=16 -G WRITE_BYTES=9 -G READ_BYTES=7
out16: read_slang ura_pkg.sv ura_prt_strm_pkg.sv ura_prt_strm_ring.sv ura_prt_strm_ring_formal.sv --top ura_prt_strm_ring_formal -G BUF_BYTES=16 -G WRITE_BYTES=7 -G READ_BYTES=8
prep -top ura_prt_strm_ring_formal
memory_map
opt -full

[files]
../../../rtl/common/ura_pkg.sv
../../../rtl/ports/ura_prt_strm_pkg.sv
../../../rtl/ports/ura_prt_strm_ring.sv
ura_prt_strm_ring_formal.sv
