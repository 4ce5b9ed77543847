[gold]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include @ROOT@/rtl/pkg/fb_pkg.sv @ROOT@/rtl/common/fb_fifo.sv @GOLD@
prep -top fb_writer_pack

[gate]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include @ROOT@/rtl/pkg/fb_pkg.sv @ROOT@/rtl/common/fb_fifo.sv @GATE@
prep -top fb_writer_pack

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
