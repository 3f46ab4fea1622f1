# slang options for every shipped build. Everything is on and every warning
# is an error, but for the waivers below.
-Weverything
-Werror
--error-limit 0

# The package holds the register map and sizes of every unit, and units not
# built yet are the only readers of many of them.
-Wno-unused-package-parameter
-Wno-unused-package-typedef
-Wno-unused-package-subroutine

# Interfaces and shared cells (RAM wrappers) of units not built yet
# are compiled with the design before anything instantiates them.
-Wno-unused-def

# Unused signals and ports are checked by verilator -Wall, whose
# waivers can be limited to one file. slang can only waive them for the
# whole build.
-Wno-unused-port
-Wno-unused-but-set-variable

# A case with a default item is complete. This warning asks for every enum
# value by name even then.
-Wno-case-enum-explicit
