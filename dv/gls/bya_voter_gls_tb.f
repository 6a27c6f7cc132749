+define+BYA_NETLIST
-f dv/voter/tb/bya_voter_tb.f
