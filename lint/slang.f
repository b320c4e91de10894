// =============================================================================
// lint/slang.f
// Lint waivers for slang
// =============================================================================

// Width casts in parameterized code are needed at other parameter values
-Wno-useless-cast
