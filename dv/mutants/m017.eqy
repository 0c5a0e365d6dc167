# m017 inverts the pointer match in the remove logic of wf_sharer_codec.
# This proves the codec of the large build, the only one with the pointer format, equal with and
# without the fault on every port but remove_o. remove_o is left open in every codec instance
# (wf_sf_decide and wf_sf_pipeline), so the fault reaches no load.
# make mutants writes the faulty copy into build/mutants/m017/tree first.

[gold]
read_slang --top wf_sharer_codec -Irtl rtl/wf_cfg_large_pkg.sv rtl/wf_pkg.sv rtl/wf_sharer_codec.sv
prep -top wf_sharer_codec
delete -port wf_sharer_codec/remove_o

[gate]
read_slang --top wf_sharer_codec -Ibuild/mutants/m017/tree/rtl build/mutants/m017/tree/rtl/wf_cfg_large_pkg.sv build/mutants/m017/tree/rtl/wf_pkg.sv build/mutants/m017/tree/rtl/wf_sharer_codec.sv
prep -top wf_sharer_codec
delete -port wf_sharer_codec/remove_o

[match *]
nodefault
gold-match *_i
gold-match *_o

[partition *]
merge *_o

[strategy sby]
use sby
depth 1
