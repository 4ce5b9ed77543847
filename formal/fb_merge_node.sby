# one merge tree node at its tree depth of 6, coordinates of 3 bits, values of
# 4 bits (integer sums) or 32 bits (FP32 sums): each input a pass of
# increasing coordinates closed by a last element, held until popped; the
# output is strictly increasing within a pass, both lasts leave together, and
# a watched coordinate of a watched pass leaves exactly once if either input
# held it, never otherwise, with the sum of both values (integer) or a lone
# value unchanged (both modes)
# prove tasks are bounded (smtbmc bmc from reset, 15 cycles with integer sums
# and 14 with FP32 sums, the deepest that stay near five minutes of CPU time
# per task; abc pdr found no proof); cover searches to depth 14
[tasks]
prove_int prove int
prove_fp prove fp
cover_int cover int

[options]
prove: mode bmc
prove_int: depth 15
prove_fp: depth 14
cover: mode cover
cover: depth 14
timeout 3600

[engines]
smtbmc bitwuzla

[script]
int: read_slang -DFORMAL -DSYNTHESIS -I . -G INT=1 -G CRD_W=3 -G VAL_W=4 fb_pkg.sv fb_fifo.sv fb_compound_add.sv fb_fp32_add.sv fb_merge_node.sv fb_merge_node_props.sv --top fb_merge_node_props
fp: read_slang -DFORMAL -DSYNTHESIS -I . -G INT=0 -G CRD_W=3 -G VAL_W=32 fb_pkg.sv fb_fifo.sv fb_compound_add.sv fb_fp32_add.sv fb_merge_node.sv fb_merge_node_props.sv --top fb_merge_node_props
prep -top fb_merge_node_props

[files]
rtl/include/fb_assert.svh
rtl/pkg/fb_pkg.sv
rtl/common/fb_fifo.sv
rtl/common/fb_compound_add.sv
rtl/common/fb_fp32_add.sv
rtl/cluster/fb_merge_node.sv
formal/fb_merge_node_props.sv
