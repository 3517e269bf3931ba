# Row cutting for units with macro rows

# Cut rows back to the full macro halo, so no row is left in a gap between two macros
cut_rows -halo_width_x 20 -halo_width_y 20
