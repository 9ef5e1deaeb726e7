// ============================================================================
// tb_fifo.vlt : public access for pointer and count upsets
// =====================================================================