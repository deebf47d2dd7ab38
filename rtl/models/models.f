// ============================================================================
// models.f  Simulation models of the hard macros
// ============================================================================
rtl/models/fakeregfile_128x64.v
