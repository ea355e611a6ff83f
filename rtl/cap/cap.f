cap/mtp_cap_arb.sv
cap/mtp_cap_slots.sv
cap/mtp_cap.sv
