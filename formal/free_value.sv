// Free bit in every cycle, replaced by a cut point in the proof script.
(* blackbox *)
module free_value (
    output wire value
);
endmodule
