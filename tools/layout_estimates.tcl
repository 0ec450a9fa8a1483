# Wire estimates of the layout steps

# Load the platform's layer values as the flow does
source [file join $::env(PLATFORM_DIR) setRC.tcl]

# Estimate from the extraction rules of the sign-off step
# The option keeps the rules in force where a step sources setRC.tcl again.
set_extraction_rules_file -flow $::env(RCX_RULES)
