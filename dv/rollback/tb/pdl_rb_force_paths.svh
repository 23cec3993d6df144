// Nets inside the unit that the fault tests force, named in this one place.
//   PDL_RB_RAM_RDATA   rdata_out of the data macro of row bank 0 (way 0) and column bank 0
//                      (bytes 0 to 3 of a line), byte k's code in bits 13k+12:13k
//   PDL_RB_EPOCH_COPY  one bit of the complement copy of the epoch controller's state
// The specification names the macro's pins but not the instance paths, so both stay
// undefined until the design gives them, and the tests that need them fail until then.
