[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -I include -I . --top dll_window_prove cs_ram_1r1w.v cs_secded64_enc.v cs_secded64_dec.v cs_dll_lcrc.v cs_dll_tx.v cs_dll_rply.v dll_window_prove.sv
prep -flatten -top dll_window_prove
# RAM reads return any value, which covers every content the RAMs can hold
cutpoint t:$mem_v2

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
dll_window_prove.sv
