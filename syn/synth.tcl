# Generic Yosys synthesis of the default build with the ASAP7 macros as blackboxes
yosys -import

set platform $::env(FLOW_HOME)/platforms/asap7
foreach macro {fakeram_256x64 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty -lib $platform/lib/NLDM/$macro.lib
}

read_slang -D BSQ_ASAP7_MACROS --keep-hierarchy --top bsq_decoder -f rtl/bsq_default.f
hierarchy -check -top bsq_decoder
synth -top bsq_decoder
tee -q -o $::env(SYNTH_OUT)/cells.txt stat
