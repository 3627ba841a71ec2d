track/hm_track.sv
