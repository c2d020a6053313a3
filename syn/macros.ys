# SRAM macro list of one configuration (make macros, syn/macros.mk): after read_slang of the
# design with AXL_ASAP7, the technology wrappers instantiate the platform's macros; their
# behavioural models become black boxes, the hierarchy is flattened and the count of each macro
# is printed by stat.
hierarchy -top axl_l2c
blackbox fakeram* fakeregfile*
flatten
stat
