// =============================================================================
// slang.f : slang lint waivers with their reasons
// =============================================================================

// A unique case keeps its default so that synthesis and simulation both see
// an assignment for codes that are never reached.
-Wno-case-redundant-default

// The RAM wrapper widens data to the macro width. At some parameter values
// the widths are equal and the cast does nothing.
-Wno-useless-cast
