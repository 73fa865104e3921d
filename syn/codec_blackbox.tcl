# The codec's own logic alone (make synth-unit-codec, the flow's SYNTH_CANONICALIZE_TCL):
# after elaboration, every instance of a codec unit that make synth synthesizes and times
# alone (the lanes' encoder and syndrome units, the solvers, the Chien engines, the
# correction unit) becomes a black box with its ports, so the flow maps only the codec's own
# logic. read_slang cannot black-box these units itself (they take type parameters); each
# instance is its own module here, named after the unit and the instance path. The flow's
# choice of the hierarchy to keep asks every black box for a size: none is counted here.
foreach unit {idn_bch_encsyn idn_kes_ibm idn_chien idn_corr} {
  blackbox "${unit}\$*"
  foreach box [tee -q -s result.string select -list-mod "=${unit}\$*"] {
    rtlil::set_attr -mod -uint $box gate_cost_equivalent 0
  }
}
