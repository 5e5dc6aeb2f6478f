# Rewire the three copies of u_reg so that the harness sees each as raw ^ flip
setattr -mod -unset keep_hierarchy *
flatten
opt_clean
rename -wire -suffix _flop t:$dff t:$sdff t:$dffe t:$sdffe t:$sdffce
connect -port u_reg.u_copy0.value_reg_flop Q raw0
connect -nounset -set u_reg.u_copy0.value_reg seen0
connect -port u_reg.u_copy1.value_reg_flop Q raw1
connect -nounset -set u_reg.u_copy1.value_reg seen1
connect -port u_reg.u_copy2.value_reg_flop Q raw2
connect -nounset -set u_reg.u_copy2.value_reg seen2
opt_clean
check -assert
