// slang lint waivers, passed with -f
// Every waiver is a -Wno-<name> or --suppress-warnings line with the reason on the line above.
