# Top-level parameter sets, one line per configuration. The values are those of the
# configuration table of the specification and of axl_pkg::CfgGateway, CfgController and
# CfgSmoke; the top level rebuilds its configuration from these integers. Adding a
# configuration is one CFG_<name> line plus its name in CONFIGS.
#
# TEST_CONFIGS are test-only parameter sets: make test builds the testbench for each and runs
# its list dv/tests/tests_<name>.list, but lint and elab do not (they cover CONFIGS). spm2k is
# the Controller point with 8 ways: a 2 KiB scratchpad slot per way, smaller than a 4 KiB page,
# for the scratchpad slot crossing test (spm_cross). bank1m is one bank of 16 ways holding the
# whole 1 MiB (1,024 sets): its replacement state (15 bits per set) exceeds 4,096 bits and is
# split into several arrays, which no shipped configuration builds.

CONFIGS := gateway controller smoke
TEST_CONFIGS := spm2k bank1m

CFG_gateway    := NumPorts=4 PortDataW=128 NumMemPorts=2 MemDataW=128 CacheBytes=1048576 \
                  NumBanks=4 NumWays=16 NumMshr=16 NumWb=8 NumStreams=16 PfBudget=64 NumParts=8
CFG_controller := NumPorts=2 PortDataW=64 NumMemPorts=1 MemDataW=64 CacheBytes=16384 \
                  NumBanks=1 NumWays=4 NumMshr=4 NumWb=2 NumStreams=2 PfBudget=8 NumParts=2
CFG_smoke      := NumPorts=3 PortDataW=64 NumMemPorts=1 MemDataW=128 CacheBytes=65536 \
                  NumBanks=2 NumWays=8 NumMshr=8 NumWb=4 NumStreams=4 PfBudget=16 NumParts=4
CFG_spm2k      := NumPorts=2 PortDataW=64 NumMemPorts=1 MemDataW=64 CacheBytes=16384 \
                  NumBanks=1 NumWays=8 NumMshr=4 NumWb=2 NumStreams=2 PfBudget=8 NumParts=2
CFG_bank1m     := NumPorts=2 PortDataW=128 NumMemPorts=1 MemDataW=128 CacheBytes=1048576 \
                  NumBanks=1 NumWays=16 NumMshr=16 NumWb=8 NumStreams=4 PfBudget=16 NumParts=8
