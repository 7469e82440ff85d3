// ============================================================================
// slang.f : slang lint waivers, each with its reason
// ============================================================================

// A cast to a parameter width is needed at some parameter values and looks
// useless at the values where the widths already agree.
-Wno-useless-cast
