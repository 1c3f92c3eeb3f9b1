# MACROS
# With the shared 2 um halo the macro placer packs two fill macros 4 um apart with their pin edges
# facing each other. The tapcell step cuts the rows 2 um around every macro, so that slot has no rows,
# yet global placement puts the port buffers of the fill data in it. Detailed placement then has to
# move 193 cells more than 10 um, up to 38 um, and it fails (DPL-0036) once one of them is past its
# displacement limit, here or after the buffers of clock tree synthesis and global routing are added.
# A 10 um halo keeps at least 16 um of rows between any two macros for the cells at their pins, and the
# largest move of detailed placement drops to 20 um.
export MACRO_PLACE_HALO = 10 10
