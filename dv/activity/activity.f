dv/activity/activity.vlt
dv/activity/sae_activity_pkg.sv
dv/activity/sae_activity_window.sv
dv/activity/sae_activity_gate.sv
dv/activity/sae_activity_work.sv
dv/activity/sae_activity_bind.sv
