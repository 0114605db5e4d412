# Constant tables become logic. The PDK has no ROM macro, and the RAM size check
# of the flow would otherwise refuse the microcode ROM.
memory_collect
memory_map -rom-only
