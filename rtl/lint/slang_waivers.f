// slang lint waivers, passed with -f
// Every waiver is a -Wno-<name> or --suppress-warnings line with the reason on the line above.
# The group does not connect the sequencer's ECC ports yet; remove both when
# it wires them
-Wno-unconnected-input-port
-Wno-unconnected-output-port
