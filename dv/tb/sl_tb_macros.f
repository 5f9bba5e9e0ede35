// =============================================================================
// sl_tb_macros.f: switch testbench on RAM macro models
// =============================================================================

+define+SL_RAM_MACROS
-f syn/models/models.f
-f dv/tb/sl_tb.f
