# m018 changes the starting value of high_agent in wf_sharer_codec from '0 to '1.
# This proves the codec of the large build, the only one with the pointer format, equal with and
# without the fault on every port. high_agent is rewritten whenever mask_i is nonzero and is not
# used when it is zero, so high_agent itself is left unmatched.
# make mutants writes the faulty copy into build/mutants/m018/tree first.

[gold]
read_slang --top wf_sharer_codec -Irtl rtl/wf_cfg_large_pkg.sv rtl/wf_pkg.sv rtl/wf_sharer_codec.sv
prep -top wf_sharer_codec

[gate]
read_slang --top wf_sharer_codec -Ibuild/mutants/m018/tree/rtl build/mutants/m018/tree/rtl/wf_cfg_large_pkg.sv build/mutants/m018/tree/rtl/wf_pkg.sv build/mutants/m018/tree/rtl/wf_sharer_codec.sv
prep -top wf_sharer_codec

[match *]
nodefault
gold-nomatch *high_agent*
gate-nomatch *high_agent*
gold-match *_i
gold-match *_o

[partition *]
merge *_o

[strategy sby]
use sby
depth 1
