// slang options for the lint target, followed by any waivers with their reasons
-Wextra
-Werror
// Width casts in code sized by parameters are redundant at one build size and needed at the other.
-Wno-useless-cast
// A default arm under unique case keeps outputs defined for encodings that only a parity-corrupted
// state word can hold.
-Wno-case-redundant-default
