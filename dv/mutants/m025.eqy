# m025 changes the idle value of rd_poison_o in wf_mem_read from '0 to '1.
# The design reads rd_poison[t] only in tracker entry t, and only as rd_done_i && rd_poison_i.
# This proves the read path joined to one tracker entry (wf_m025_pair) equal with and without
# the fault on every output of both modules, for any choice of tracker on any cycle, in the small
# build. The rd_done and rd_poison flags are left unmatched, so that their flops and the entry's
# poison logic fall into one partition. Matching them cuts that partition at rd_done, and it then
# fails, because rd_done can be set there without the read that sets the poison flag.
# make mutants writes the faulty copy into build/mutants/m025/tree first.

[gold]
read_slang --top wf_m025_pair -Irtl rtl/wf_cfg_small_pkg.sv rtl/wf_pkg.sv dv/mutants/wf_m025_pair.sv -y rtl --libext .sv
expose -input w:u_*.*_i w:u_*.clk_i w:u_*.rst_ni w:u_entry.rd_done_i w:u_entry.rd_poison_i %u %u %u %d
expose w:u_*.*_o w:u_mem_read.rd_done_o w:u_mem_read.rd_poison_o %u %d
prep -top wf_m025_pair

[gate]
read_slang --top wf_m025_pair -Ibuild/mutants/m025/tree/rtl build/mutants/m025/tree/rtl/wf_cfg_small_pkg.sv build/mutants/m025/tree/rtl/wf_pkg.sv dv/mutants/wf_m025_pair.sv -y build/mutants/m025/tree/rtl --libext .sv
expose -input w:u_*.*_i w:u_*.clk_i w:u_*.rst_ni w:u_entry.rd_done_i w:u_entry.rd_poison_i %u %u %u %d
expose w:u_*.*_o w:u_mem_read.rd_done_o w:u_mem_read.rd_poison_o %u %d
prep -top wf_m025_pair

[match *]
nodefault
gold-nomatch *rd_poison*
gate-nomatch *rd_poison*
gold-nomatch *rd_done*
gate-nomatch *rd_done*
gold-match *_q
gold-match *_i
gold-match *_o

[partition *]
merge *_o

# Only the SymbiYosys strategy is used, because the sat strategy was seen to pass a partition of
# this pair whose outputs differ.
[strategy sby]
use sby
depth 5
