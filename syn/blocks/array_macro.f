// Sources of the block array_macro: every RTL file and the block wrapper.
-f rtl/nh_npu.f
syn/blocks/nh_array_accum.v
