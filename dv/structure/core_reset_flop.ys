# The cores' warm reset leaves the frame straight from flops set asynchronously by rst_ni
read_slang -f rtl/pdl_frame.f --top pdl_frame
hierarchy -top pdl_frame
proc
flatten
opt_clean -purge
select -set drivers w:frame_core_reset_o %ci1 c:* %i
select -assert-any @drivers
select -assert-none @drivers t:$adff t:$aldff %u %d
select -assert-none @drivers w:rst_ni %co1:+[ARST,ALOAD] c:* %i %d
