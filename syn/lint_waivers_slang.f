// Lint waivers for slang
//
// Each waiver is a -Wno option with its reason in the comment above it.

// A cast to a parameter width is needed at some parameter values and has no
// effect at others, such as the macro address cast in the RAM wrapper.
-Wno-useless-cast

// A unique case keeps its default arm, so that an encoding outside the listed
// ones still has defined logic in synthesis while the simulator flags it.
-Wno-case-redundant-default
