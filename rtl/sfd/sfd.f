rtl/sfd/cuwb_sfd_pow.sv
rtl/sfd/cuwb_sfd_cir.sv
rtl/sfd/cuwb_sfd_despread.sv
rtl/sfd/cuwb_sfd_mag.sv
rtl/sfd/cuwb_sfd_ref.sv
rtl/sfd/cuwb_sfd_match.sv
rtl/sfd/cuwb_sfd.sv
