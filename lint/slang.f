// =============================================================================
// slang.f : slang lint options and waivers
// =============================================================================

// Every warning fails lint
-Werror
