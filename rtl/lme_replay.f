rtl/lme_replay.sv
