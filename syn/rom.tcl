# ipk_top is synthesized with the cores as boxes. slang cannot box a module with
# type parameters, so we empty the elaborated core modules here instead.
if {$::env(DESIGN_NAME) eq "ipk_top"} {
  blackbox {ipk_core$*}
  hierarchy -top ipk_top
}

# Constant tables become logic. The PDK has no ROM macro, and the RAM size check
# of the flow would otherwise refuse the microcode ROM.
memory_collect
memory_map -rom-only
