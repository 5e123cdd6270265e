set ::sta_recovery_removal_checks_enabled 1
puts "recovery_removal_checks $::sta_recovery_removal_checks_enabled"
