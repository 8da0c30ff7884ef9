[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -I include -I . --top dll_replay_prove cs_ram_1r1w.v cs_secded64_enc.v cs_secded64_dec.v cs_dll_lcrc.v cs_dll_tx.v cs_dll_rply.v dll_replay_prove.sv
prep -flatten -top dll_replay_prove
# a read past the end of a vector is free in every cycle
techmap t:$shiftx
setundef -anyseq

[files]
include/cs_params.vh ../../rtl/include/cs_params.vh
include/cs_tlp.vh ../../rtl/include/cs_tlp.vh
include/cs_dll.vh ../../rtl/include/cs_dll.vh
include/cs_dllp.vh ../../rtl/include/cs_dllp.vh
include/cs_secded.vh ../../rtl/include/cs_secded.vh
../../rtl/common/cs_ram_1r1w.v
../../rtl/common/cs_secded64_enc.v
../../rtl/common/cs_secded64_dec.v
../../rtl/dll/cs_dll_lcrc.v
../../rtl/dll/cs_dll_tx.v
../../rtl/dll/cs_dll_rply.v
dll_prove_harness.svh
dll_replay_prove.sv
