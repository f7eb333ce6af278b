# SIDE COLUMNS
# Pin edges face the middle: MY on the left, R0 on the right
place_macro -macro_name {u_scale.u_store/u_bank0.u_ram/g_macro.g_column\[0\].u_macro} -location {3.024 3.24} -orientation MY
place_macro -macro_name {u_scale.u_store/u_bank1.u_ram/g_macro.g_column\[0\].u_macro} -location {3.024 93.15} -orientation MY
place_macro -macro_name {u_bundles/g_bank\[0\].u_ram/g_macro.g_column\[0\].u_macro} -location {213.678 3.24} -orientation R0
place_macro -macro_name {u_bundles/g_bank\[1\].u_ram/g_macro.g_column\[0\].u_macro} -location {213.678 93.15} -orientation R0

# MIDDLE STACK
# Back to back, pin edges facing the side columns across 53 um channels
place_macro -macro_name {u_fp/u_issue/u_pairs/g_macro.g_column\[0\].u_macro} -location {89.748 3.24} -orientation R0
place_macro -macro_name {u_fp/u_issue/u_pairs/g_macro.g_column\[1\].u_macro} -location {127.008 3.24} -orientation MY
place_macro -macro_name {u_fp/u_issue/u_pairs/g_macro.g_column\[2\].u_macro} -location {89.748 93.15} -orientation R0
place_macro -macro_name {u_obuf/u_ram.u_ram/g_macro.g_column\[0\].u_macro} -location {127.008 93.15} -orientation MY
