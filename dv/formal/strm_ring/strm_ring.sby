[tasks]
chunk16
out16
chunk128
out128

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
chunk16: read_slang ura_pkg.sv ura_prt_strm_pkg.sv ura_prt_strm_ring.sv ura_prt_strm_ring_formal.sv --top ura_prt_strm_ring_formal -G BUF_BYTES=16 -G WRITE_BYTES=9 -G READ_BYTES=7
out16: read_slang ura_pkg.sv ura_prt_strm_pkg.sv ura_prt_strm_ring.sv ura_prt_strm_ring_formal.sv --top ura_prt_strm_ring_formal -G BUF_BYTES=16 -G WRITE_BYTES=7 -G READ_BYTES=8
chunk128: read_slang ura_pkg.sv ura_prt_strm_pkg.sv ura_prt_strm_ring.sv ura_prt_strm_ring_byte_formal.sv --top ura_prt_strm_ring_byte_formal -G BUF_BYTES=128 -G WRITE_BYTES=72 -G READ_BYTES=57
out128: read_slang ura_pkg.sv ura_prt_strm_pkg.sv ura_prt_strm_ring.sv ura_prt_strm_ring_byte_formal.sv --top ura_prt_strm_ring_byte_formal -G BUF_BYTES=128 -G WRITE_BYTES=57 -G READ_BYTES=64
chunk16: prep -top ura_prt_strm_ring_formal
out16: prep -top ura_prt_strm_ring_formal
chunk128: prep -top ura_prt_strm_ring_byte_formal
out128: prep -top ura_prt_strm_ring_byte_formal
memory_map
opt -full

[files]
../../../rtl/common/ura_pkg.sv
../../../rtl/ports/ura_prt_strm_pkg.sv
../../../rtl/ports/ura_prt_strm_ring.sv
ura_prt_strm_ring_formal.sv
ura_prt_strm_ring_byte_formal.sv
