// slang waivers

// A default arm under unique case keeps X out of simulation and gives synthesis a value for unused codes
-Wno-case-redundant-default

// A width cast in a parameterized module is needed for some parameter values and redundant for others
-Wno-useless-cast
