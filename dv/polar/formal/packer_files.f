dzg_beat_packer.sv
dzg_beat_packer_formal.sv
