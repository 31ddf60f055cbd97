# ============================================================================
# M13.eqy : reset value of fin_valid against the transform unit
# ============================================================================
# @GOLD@ and @GATE@ stand for the design and the mutant copy. The bank
# pipeline is the same on both sides and is cut out as a black box. The
# asynchronous resets are modelled by async2sync, and both sides start from
# the state of a simulation that holds rst_n low for all its cycles, so the
# mutated reset value is in it. Releasing reset within the simulation would
# let the first cycle rewrite the register and hide the mutant.

[gold]
read_slang --keep-hierarchy -I @GOLD@/rtl/include --top bol_fft -G MAX_FFT_LOG2=13 @GOLD_LIST:rtl/fft/fft.f@ @GOLD@/rtl/common/bol_ram_sp.v @GOLD@/rtl/macros/fakeram7_2048x39.v @GOLD@/rtl/macros/fakeram7_256x32.v
hierarchy -top bol_fft
proc
delete bol_fft_datapath*/c:*
sim -clock clk -resetn rst_n -rstlen 4 -n 3 -zinit -w
blackbox bol_fft_datapath*
hierarchy -top bol_fft
flatten
prep -top bol_fft
async2sync

[gate]
read_slang --keep-hierarchy -I @GATE@/rtl/include --top bol_fft -G MAX_FFT_LOG2=13 @GATE_LIST:rtl/fft/fft.f@ @GATE@/rtl/common/bol_ram_sp.v @GATE@/rtl/macros/fakeram7_2048x39.v @GATE@/rtl/macros/fakeram7_256x32.v
hierarchy -top bol_fft
proc
delete bol_fft_datapath*/c:*
sim -clock clk -resetn rst_n -rstlen 4 -n 3 -zinit -w
blackbox bol_fft_datapath*
hierarchy -top bol_fft
flatten
prep -top bol_fft
async2sync

# The mutated register and the busy flags that gate it are left to the
# proof, and the scheduler's outputs, which show the busy flags, form one
# partition.
[match *]
gold-nomatch u_core.fin_valid
gold-nomatch u_sched.fin_valid
gold-nomatch fin_valid
gold-nomatch u_sched.sr_busy

[collect *]
group /(u_sched\..*)|(fft_.*)/

[strategy simple]
use sat
depth 3

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
